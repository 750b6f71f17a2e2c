// bank to host agent, d2h data beats of one kind (snoop answers or writebacks)
interface sea_ldata_if;
  import sea_pkg::*;

  logic      valid;
  logic      ready;
  d2h_data_t beat;

  modport bank(output valid, output beat, input ready);
  modport agent(input valid, input beat, output ready);
  modport mon(input valid, input beat, input ready);
endinterface
