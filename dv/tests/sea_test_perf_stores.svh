// perf_hit_rate with one access in three a store of a whole 32-byte beat, which writes whole
// words and so needs no read of the line
class sea_test_perf_hit_rate_stores extends sea_test_perf_hit_rate;
  function new(sea_tb_env env);
    super.new(env);
    figure_name = "hit_rate_stores";
  endfunction

  virtual task port_loop(int unsigned port, ref bit running);
    int unsigned count;
    count = 0;
    while (running) begin
      sea_axi_item item;
      logic [LINE_ADDR_W-1:0] line;
      line = env.contiguous_line($urandom % line_count);
      if (count % 3 == 2) begin
        item = env.store_item({line, 6'($urandom % 2 * 32)}, random_beat());
      end else begin
        item = env.load_item({line, 6'($urandom % 2 * 32)});
      end
      env.masters[port].post(item);
      count++;
    end
  endtask
endclass
