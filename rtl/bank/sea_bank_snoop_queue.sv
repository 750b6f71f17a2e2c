module sea_bank_snoop_queue
  import sea_pkg::*;
  import sea_bank_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                     in_valid,
    input snoop_head_t              in_head,
    input logic        [LINE_W-1:0] in_data,

    // answer header and forwarded data beats, sent independently
    output logic         head_valid,
    input  logic         head_ready,
    output bank_snprsp_t head,
    output logic         data_valid,
    input  logic         data_ready,
    output d2h_data_t    data,

    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  snoop_head_t                head_q       [DEPTH];
  logic        [   PTR_W-1:0] write_ptr_q;
  logic        [   PTR_W-1:0] read_ptr_q;
  logic        [  LINE_W-1:0] ram_data;

  snoop_head_t                front;
  logic                       front_valid;
  logic                       sent_q;
  logic                       header_done;
  logic        [         1:0] loaded_q;
  logic                       data_done;
  logic                       load;
  logic                       pop;
  logic                       out_valid_q;
  logic                       out_beat_q;
  logic                       out_poison_q;
  logic        [SNP_ID_W-1:0] out_id_q;

  always_ff @(posedge clk) begin
    if (in_valid) head_q[write_ptr_q] <= in_head;
  end

  sea_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(LINE_W),
      .FLOP_BITS(RAM_FLOP_BITS_MAX)
  ) u_ram (
      .clk          (clk),
      .read_enable  (load),
      .read_address (read_ptr_q),
      .read_data    (ram_data),
      .write_enable (in_valid),
      .write_address(write_ptr_q),
      .write_data   (in_data)
  );

  assign front = head_q[read_ptr_q];
  assign front_valid = count != '0;

  // header of the front entry
  assign head_valid = front_valid && !sent_q;
  assign head.op = front.op;
  assign head.id = front.id;
  assign header_done = sent_q || head_ready;

  // its data beats, beat zero first, through the output stage
  assign load = front_valid && front.data && loaded_q != 2'd2 && (!out_valid_q || data_ready);
  assign data_done = !front.data || loaded_q == 2'd2 || (load && loaded_q == 2'd1);
  assign pop = front_valid && header_done && data_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count       <= '0;
      sent_q      <= 1'b0;
      loaded_q    <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (in_valid) write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      count <= count + COUNT_W'(in_valid) - COUNT_W'(pop);
      if (pop) begin
        sent_q   <= 1'b0;
        loaded_q <= '0;
      end else begin
        if (head_valid && head_ready) sent_q <= 1'b1;
        if (load) loaded_q <= loaded_q + 1'b1;
      end
      if (load) out_valid_q <= 1'b1;
      else if (data_ready) out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_beat_q   <= loaded_q[0];
      out_poison_q <= front.poison;
      out_id_q     <= front.id;
    end
  end

  assign data_valid  = out_valid_q;
  assign data.kind   = DDATA_SNOOP;
  assign data.tag    = LINK_TAG_W'(out_id_q);
  assign data.beat   = out_beat_q;
  assign data.poison = out_poison_q;
  assign data.data   = out_beat_q ? ram_data[BEAT_W+:BEAT_W] : ram_data[0+:BEAT_W];

endmodule
