module sea_credit_counter_formal #(
    parameter  int unsigned MAX     = 5,
    localparam int unsigned COUNT_W = $clog2(MAX + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               load,
    input logic [COUNT_W-1:0] load_value,
    input logic               spend,
    input logic               give
);

  localparam logic [COUNT_W-1:0] LIMIT = COUNT_W'(MAX);

  logic [COUNT_W-1:0] count;
  logic               available;
  logic [COUNT_W-1:0] loaded;
  logic [COUNT_W-1:0] outstanding;
  logic               reset_seen = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  starts_in_reset :
  assume property (@(posedge clk) reset_seen || !rst_n);

  // credits spent and not yet given back, counted apart from the counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded      <= '0;
      outstanding <= '0;
    end else if (load) begin
      loaded      <= load_value;
      outstanding <= '0;
    end else if (spend && !give) begin
      outstanding <= outstanding + 1'b1;
    end else if (give && !spend) begin
      outstanding <= outstanding - 1'b1;
    end
  end

  // the user spends only an available credit, gives back only one it spent and loads at
  // most the limit
  spend_available :
  assume property (@(posedge clk) disable iff (!rst_n) !(spend && !load) || available);

  give_spent :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(give && !spend && !load) || outstanding != '0);

  load_limited :
  assume property (@(posedge clk) disable iff (!rst_n) !load || load_value <= LIMIT);

  // every credit is in the counter or with the user
  credits_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, count} + {1'b0, outstanding} == {1'b0, loaded});

  sea_credit_counter #(
      .MAX(MAX)
  ) u_counter (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_value(load_value),
      .spend     (spend),
      .give      (give),
      .count     (count),
      .available (available)
  );

  sea_credit_checker #(
      .MAX(MAX)
  ) u_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_value(load_value),
      .spend     (spend),
      .give      (give),
      .count     (count),
      .available (available)
  );

endmodule
