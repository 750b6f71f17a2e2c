// host_store data is the whole line after the store
virtual class sea_mem_observer;

  pure virtual function void host_store(longint unsigned cycle, bit [41:0] line, bit [511:0] data,
                                        bit [63:0] mask);

  pure virtual function void host_load(longint unsigned cycle, bit [41:0] line, bit [511:0] data);

  pure virtual function void device_writeback(longint unsigned cycle, bit [41:0] line,
                                              bit [511:0] data, bit poison);

endclass
