// expected memory for the selftest: one agent writes a line at a time, so the last write wins
class sea_selftest_memory extends sea_mem_observer;

  string           name                         = "selftest_memory";
  longint unsigned seed;
  line_data_t      image              [line_t];
  bit              poison             [line_t];
  int unsigned     loads_checked;
  int unsigned     writebacks_checked;
  int unsigned     poisoned;

  function new(longint unsigned seed);
    this.seed = seed;
  endfunction

  function line_data_t value(line_t line);
    return image.exists(line) ? image[line] : initial_line(seed, line);
  endfunction

  function bit is_poisoned(line_t line);
    return poison.exists(line) && poison[line];
  endfunction

  function void store(line_t line, line_data_t data, bit [63:0] mask);
    image[line] = merge_line(value(line), data, mask);
    if (mask == '1) begin
      poison[line] = 1'b0;
    end
  endfunction

  function void check(string who, line_t line, line_data_t data);
    if (is_poisoned(line)) begin
      return;
    end
    loads_checked++;
    void'(sea_tb_report::check(
        data == value(
            line
        ),
        name,
        $sformatf(
            "%s read line 0x%0h: got %0h expected %0h", who, line, data[63:0], value(line) >> 0)
    ));
  endfunction

  virtual function void host_store(longint unsigned cycle, bit [41:0] line, bit [511:0] data,
                                   bit [63:0] mask);
    store(line, data, mask);
  endfunction

  virtual function void host_load(longint unsigned cycle, bit [41:0] line, bit [511:0] data);
    check("peer", line, data);
  endfunction

  virtual function void device_writeback(longint unsigned cycle, bit [41:0] line, bit [511:0] data,
                                         bit poison);
    if (poison) begin
      poisoned++;
      this.poison[line] = 1'b1;
      image[line] = data;
      return;
    end
    if (!is_poisoned(line)) begin
      writebacks_checked++;
      void'(sea_tb_report::check(
          data == value(
              line
          ),
          name,
          $sformatf(
              "device data written to home memory for line 0x%0h is stale", line)
      ));
    end
  endfunction

endclass
