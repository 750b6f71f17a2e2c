package sea_bank_tb_pkg;
  import sea_pkg::*;
  import sea_pf_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] byte_mask_t;

  localparam int unsigned SNOOP_IDS = 16;
  localparam int unsigned SNOOP_LIMIT = H2D_SNP_CREDITS;

  class sea_bank_log;
    static longint cycle;
    static int unsigned errors;

    static function void error(string text);
      errors++;
      if (errors <= 60) begin
        $display("ERROR cycle %0d: %s", cycle, text);
      end
    endfunction

    static function void info(string text);
      $display("INFO cycle %0d: %s", cycle, text);
    endfunction
  endclass

  class sea_bank_settings;
    int unsigned bank_index;
    int unsigned capacity;
    int unsigned ways;
    int unsigned banks;
    int unsigned mshrs;
    int unsigned sets;
    int unsigned mshrs_per_bank;
    int unsigned bank_bits;
    int unsigned set_bits;
    int unsigned tag_width;

    function new(int unsigned bank_index, int unsigned capacity, int unsigned ways,
                 int unsigned banks, int unsigned mshrs);
      this.bank_index = bank_index;
      this.capacity = capacity;
      this.ways = ways;
      this.banks = banks;
      this.mshrs = mshrs;
      sets = capacity / (LINE_BYTES * ways * banks);
      mshrs_per_bank = mshrs / banks;
      bank_bits = $clog2(banks);
      set_bits = $clog2(sets);
      tag_width = LINE_ADDR_W - bank_bits - set_bits;
    endfunction

    function line_addr_t line_of(int unsigned set, longint unsigned tag);
      line_addr_t line;
      line = line_addr_t'(tag) << (bank_bits + set_bits);
      line |= line_addr_t'(set) << bank_bits;
      line |= line_addr_t'(bank_index);
      return line;
    endfunction

    function int unsigned set_of(line_addr_t line);
      return int'((line >> bank_bits) & line_addr_t'((1 << set_bits) - 1));
    endfunction

    // distinct lines of one set, tags drawn from a seed-dependent range
    function void lines_of_set(int unsigned set, int unsigned count, ref line_addr_t lines[$]);
      longint unsigned start;
      start = longint'($urandom_range(1000, 100000)) * 64;
      for (int i = 0; i < count; i++) begin
        lines.push_back(line_of(set, start + longint'(i) * 3 + 1));
      end
    endfunction
  endclass

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < LINE_W / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old, line_data_t data, byte_mask_t mask);
    line_data_t value;
    value = old;
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (mask[i]) begin
        value[i*8+:8] = data[i*8+:8];
      end
    end
    return value;
  endfunction

  function automatic byte_mask_t word_mask(int unsigned word);
    byte_mask_t mask;
    mask = '0;
    mask[word*4+:4] = 4'hf;
    return mask;
  endfunction

  `include "sea_bank_model.svh"
  `include "sea_bank_agents.svh"
  `include "sea_bank_home.svh"
  `include "sea_bank_snooper.svh"
  `include "sea_bank_env.svh"
  `include "sea_bank_tests.svh"
  `include "sea_bank_op_tests.svh"
  `include "sea_bank_pf_tests.svh"
  `include "sea_bank_stray_tests.svh"
  `include "sea_bank_snoop_tests.svh"
  `include "sea_bank_bound_tests.svh"
  `include "sea_bank_review_tests.svh"
  `include "sea_bank_fill_tests.svh"
  `include "sea_bank_rule_tests.svh"
  `include "sea_bank_reuse_tests.svh"
  `include "sea_bank_tagerr_tests.svh"

endpackage
