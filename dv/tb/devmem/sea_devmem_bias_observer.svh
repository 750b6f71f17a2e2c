// feeds the master's reads and writes to the home's device side: table writes set the bias
// the testbench knows, and reads and writes of host-bias lines are checked against it
class sea_devmem_bias_observer extends sea_devmem_observer;

  sea_home_device device;

  function new(sea_home_device device);
    this.device = device;
  endfunction

  virtual function void devmem_event(devmem_event_t item);
    longint unsigned offset;
    offset = longint'(item.line) << 6;
    case (item.kind)
      DEVMEM_READ_ISSUED: device.device_read(offset);
      DEVMEM_WRITE_PRESENTED: device.device_write(offset);
      DEVMEM_WRITE_ISSUED: begin
        if (device.table_line(offset)) begin
          device.table_write(offset, item.data, item.strobes);
        end
      end
      DEVMEM_WRITE_DONE: begin
        if (item.applied && !device.table_line(offset)) begin
          device.device_write_done(offset, item.strobes);
        end
      end
      default: begin
      end
    endcase
  endfunction

  virtual function bit explains_partial(devmem_line_t line, bit [63:0] strobes);
    return device.explains_partial(longint'(line) << 6, strobes);
  endfunction

endclass
