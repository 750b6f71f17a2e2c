interface sea_pf_answer_if;
  import sea_pf_pkg::*;

  logic    valid;
  logic    ready;
  answer_t answer;

  modport src(output valid, output answer, input ready);
  modport dst(input valid, input answer, output ready);
  modport mon(input valid, input answer, input ready);
endinterface
