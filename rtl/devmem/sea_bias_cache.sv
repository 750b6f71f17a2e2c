module sea_bias_cache
  import sea_pkg::*;
  import sea_devmem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PAGE_W-1:0] dev_base,
    input logic [ADDR_W-1:0] bias_base,
    input logic              clear,

    input  logic          req_valid,
    output logic          req_ready,
    input  bias_request_t req,
    // a failed table read is retried instead of answered
    input  logic          hold_errors,

    // answers are sunk by their requesters
    output logic          answer_valid,
    output bias_request_t answer,
    output logic          answer_device,
    output logic          answer_error,

    // table reads and writes over the master
    output logic                        table_read_valid,
    input  logic                        table_read_ready,
    output logic [     LINE_ADDR_W-1:0] table_read_line,
    input  logic                        table_data_valid,
    input  logic                        table_data_error,
    input  logic [          LINE_W-1:0] table_data,
    output logic                        table_write_valid,
    input  logic                        table_write_ready,
    output logic [     LINE_ADDR_W-1:0] table_write_line,
    output logic [TABLE_WORD_IDX_W-1:0] table_write_word,
    output logic [    TABLE_WORD_W-1:0] table_write_data,
    output logic                        table_write_context,

    output logic                   hit,
    output logic                   miss,
    output logic                   err_valid,
    output logic [LINE_ADDR_W-1:0] err_line
);

  localparam int unsigned TAG_ROW_W = BIAS_WAYS * BIAS_TAG_W;
  localparam int unsigned DATA_ROW_W = BIAS_WAYS * TABLE_WORD_W;

  typedef enum logic [1:0] {
    LOOK_UP,
    READ_TABLE,
    WAIT_TABLE,
    INSTALL
  } look_state_e;

  // stage a: request
  logic a_valid;
  bias_request_t a_req;
  logic a_move;

  // stage b: table position
  logic b_valid;
  bias_request_t b_req;
  logic [DEV_PAGE_W-1:0] b_relative;
  logic [ADDR_W-1:0] b_offset;
  logic b_move;

  // stage c: compare, fetch and install
  logic c_valid;
  bias_request_t c_req;
  look_state_e c_state;
  logic [BIAS_SET_W-1:0] c_set;
  logic [BIAS_TAG_W-1:0] c_tag;
  logic [PAGE_BIT_W-1:0] c_bit;
  logic [LINE_ADDR_W-1:0] c_line;
  logic [TABLE_WORD_IDX_W-1:0] c_word_index;
  logic [TABLE_WORD_W-1:0] c_word;
  logic [BIAS_WAY_W-1:0] c_way;
  logic c_fill;
  logic c_read_error;
  logic c_failed;
  logic c_stale;
  logic c_done;
  logic c_write;
  logic c_take;

  // arrays
  logic [BIAS_SETS-1:0][BIAS_WAYS-1:0] valid;
  logic [TAG_ROW_W-1:0] tag_row;
  logic [DATA_ROW_W-1:0] data_row;
  logic [TAG_ROW_W-1:0] tag_write_row;
  logic [DATA_ROW_W-1:0] data_write_row;
  logic [BIAS_SET_W-1:0] ram_address;
  logic ram_enable;

  // lookup result
  logic [BIAS_WAYS-1:0] way_hit;
  logic any_hit;
  logic [BIAS_WAY_W-1:0] hit_way;
  logic [BIAS_WAY_W-1:0] victim_way;
  logic [BIAS_WAY_W-1:0] replace;
  logic [TABLE_WORD_W-1:0] new_word;
  logic [TABLE_WORD_W-1:0] fetched_word;

  // pipeline moves
  assign c_take = !c_valid || c_done;
  assign b_move = b_valid && c_take && !c_write;
  assign a_move = a_valid && (!b_valid || b_move);
  assign req_ready = !a_valid || a_move;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      c_valid <= 1'b0;
    end else begin
      if (req_ready) begin
        a_valid <= req_valid;
      end
      if (a_move) begin
        b_valid <= 1'b1;
      end else if (b_move) begin
        b_valid <= 1'b0;
      end
      if (b_move) begin
        c_valid <= 1'b1;
      end else if (c_done) begin
        c_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      a_req <= req;
    end
  end

  // page within the table; its table word's offset follows in the next stage
  always_ff @(posedge clk) begin
    if (a_move) begin
      b_req      <= a_req;
      b_relative <= DEV_PAGE_W'(a_req.page - dev_base);
    end
  end

  assign b_offset = bias_base + (ADDR_W'(b_relative >> PAGE_BIT_W) << $clog2(TABLE_WORD_BYTES));

  // tag and data rams read as b moves into c
  assign ram_enable = b_move || c_write;
  assign ram_address = c_write ? c_set : b_relative[PAGE_BIT_W+:BIAS_SET_W];

  sea_ram_1p #(
      .DEPTH(BIAS_SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tag_ram (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (c_write),
      .address   (ram_address),
      .write_data(tag_write_row),
      .read_data (tag_row)
  );

  sea_ram_1p #(
      .DEPTH(BIAS_SETS),
      .WIDTH(DATA_ROW_W)
  ) u_data_ram (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (c_write),
      .address   (ram_address),
      .write_data(data_write_row),
      .read_data (data_row)
  );

  always_ff @(posedge clk) begin
    if (b_move) begin
      c_req        <= b_req;
      c_set        <= b_relative[PAGE_BIT_W+:BIAS_SET_W];
      c_tag        <= b_relative[PAGE_BIT_W+BIAS_SET_W+:BIAS_TAG_W];
      c_bit        <= b_relative[PAGE_BIT_W-1:0];
      c_line       <= b_offset[ADDR_W-1:LINE_OFF_W];
      c_word_index <= b_offset[LINE_OFF_W-1:$clog2(TABLE_WORD_BYTES)];
    end
  end

  // tag compare
  always_comb begin
    any_hit = 1'b0;
    hit_way = '0;
    victim_way = replace;
    for (int w = BIAS_WAYS - 1; w >= 0; w--) begin
      way_hit[w] = valid[c_set][w] && (tag_row[w*BIAS_TAG_W+:BIAS_TAG_W] == c_tag);
      if (way_hit[w]) begin
        any_hit = 1'b1;
        hit_way = BIAS_WAY_W'(w);
      end
      if (!valid[c_set][w]) begin
        victim_way = BIAS_WAY_W'(w);
      end
    end
  end

  assign fetched_word = table_data[c_word_index*TABLE_WORD_W+:TABLE_WORD_W];

  always_comb begin
    new_word = c_word;
    if (c_req.update) begin
      new_word[c_bit] = c_req.value;
    end
  end

  // fetch on a miss, then install; an update also writes the table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_state <= LOOK_UP;
    end else if (c_valid) begin
      unique case (c_state)
        LOOK_UP: begin
          if (any_hit && c_req.update) begin
            c_state <= INSTALL;
          end else if (!any_hit) begin
            c_state <= READ_TABLE;
          end
        end
        READ_TABLE: begin
          if (table_read_ready) begin
            c_state <= WAIT_TABLE;
          end
        end
        WAIT_TABLE: begin
          if (table_data_valid) begin
            if (!table_data_error) begin
              c_state <= INSTALL;
            end else begin
              c_state <= hold_errors ? READ_TABLE : LOOK_UP;
            end
          end
        end
        default: begin
          if (c_done) begin
            c_state <= LOOK_UP;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid && c_state == LOOK_UP) begin
      c_word <= data_row[hit_way*TABLE_WORD_W+:TABLE_WORD_W];
      c_way  <= any_hit ? hit_way : victim_way;
      c_fill <= !any_hit;
    end else if (c_valid && c_state == WAIT_TABLE && table_data_valid) begin
      c_word <= fetched_word;
    end
  end

  // a clear during the fetch leaves the entry out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_stale <= 1'b0;
    end else if (b_move) begin
      c_stale <= 1'b0;
    end else if (clear) begin
      c_stale <= 1'b1;
    end
  end

  assign c_read_error = c_valid && c_state == WAIT_TABLE && table_data_valid && table_data_error;
  assign c_failed = c_read_error && !hold_errors;
  assign c_write = c_valid && c_state == INSTALL && !c_stale &&
      (!c_req.update || table_write_ready);
  assign c_done = c_valid && ((c_state == LOOK_UP && any_hit && !c_req.update) || c_failed ||
                              (c_state == INSTALL && (!c_req.update || table_write_ready)));

  always_comb begin
    tag_write_row = tag_row;
    data_write_row = data_row;
    tag_write_row[c_way*BIAS_TAG_W+:BIAS_TAG_W] = c_tag;
    data_write_row[c_way*TABLE_WORD_W+:TABLE_WORD_W] = new_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= '0;
      replace <= '0;
    end else if (clear) begin
      valid <= '0;
    end else if (c_write && c_fill) begin
      valid[c_set][c_way] <= 1'b1;
      replace <= replace + 1'b1;
    end
  end

  assign table_read_valid = c_valid && c_state == READ_TABLE;
  assign table_read_line = c_line;

  assign table_write_valid = c_valid && c_state == INSTALL && c_req.update;
  assign table_write_line = c_line;
  assign table_write_word = c_word_index;
  assign table_write_data = new_word;
  assign table_write_context = c_req.id[0];

  // answers
  assign answer_valid = c_done;
  assign answer = c_req;
  assign answer_error = c_failed;
  assign answer_device = c_failed ? 1'b0 :
      (c_state == LOOK_UP) ? data_row[int'(hit_way)*TABLE_WORD_W+int'(c_bit)] : new_word[c_bit];

  assign hit = c_valid && c_state == LOOK_UP && any_hit;
  assign miss = c_valid && c_state == LOOK_UP && !any_hit;

  assign err_valid = c_read_error;
  assign err_line = c_line;

endmodule
