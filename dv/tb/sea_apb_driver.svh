// apb4 register access and the software bring-up sequence
class sea_apb_driver;
  virtual sea_apb_tb_if vif;
  semaphore lock;
  int unsigned max_wait = 64;

  function new(virtual sea_apb_tb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  function void drive_idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
  endfunction

  task access (bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata, logic [3:0] strb,
               output logic [31:0] rdata, output bit slverr);
    int unsigned waited;
    lock.get();
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : '0;
    vif.pstrb <= write ? strb : '0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1) begin
        rdata  = vif.prdata;
        slverr = vif.pslverr;
        break;
      end
      waited++;
      if (waited > max_wait) begin
        sea_tb_report::error("apb", $sformatf(
                             "no pready within %0d cycles at 0x%03h", max_wait, addr));
        rdata  = 'x;
        slverr = 1'b1;
        break;
      end
    end
    @(posedge vif.clk);
    drive_idle();
    lock.put();
  endtask

  task write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, output bit slverr,
             input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, slverr);
  endtask

  task read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data, output bit slverr);
    access (1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  // checked accesses for registers that must exist
  task write_ok(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    void'(sea_tb_report::check(!slverr, "apb", $sformatf("pslverr on write to 0x%03h", addr)));
  endtask

  task read_ok(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    void'(sea_tb_report::check(!slverr, "apb", $sformatf("pslverr on read of 0x%03h", addr)));
    void'(sea_tb_report::check(
        !$isunknown(data), "apb", $sformatf("x in read data of 0x%03h", addr)
    ));
  endtask

  task set_host_window(logic [PAGE_W-1:0] base, logic [PAGE_W-1:0] limit);
    write_ok(REG_HOST_BASE_LO, base[31:0]);
    write_ok(REG_HOST_BASE_HI, 32'(base[PAGE_W-1:32]));
    write_ok(REG_HOST_LIMIT_LO, limit[31:0]);
    write_ok(REG_HOST_LIMIT_HI, 32'(limit[PAGE_W-1:32]));
  endtask

  task wait_status(int unsigned bit_index, int unsigned timeout_cycles, output bit reached);
    logic [31:0] status;
    longint start;
    start   = longint'(sea_tb_report::cycle);
    reached = 1'b0;
    while (longint'(sea_tb_report::cycle) - start < longint'(timeout_cycles)) begin
      read_ok(REG_STATUS, status);
      if (status[bit_index]) begin
        reached = 1'b1;
        return;
      end
      repeat (8) @(posedge vif.clk);
    end
  endtask

  // id check, host window, link up
  task init(logic [PAGE_W-1:0] base, logic [PAGE_W-1:0] limit, int unsigned timeout_cycles);
    logic [31:0] id;
    bit up;
    read_ok(REG_ID, id);
    void'(sea_tb_report::check(id == SEA_ID_VALUE, "apb", $sformatf("ID reads 0x%08h", id)));
    set_host_window(base, limit);
    wait_status(1, timeout_cycles, up);
    void'(sea_tb_report::check(
        up, "apb", $sformatf("no link up within %0d cycles", timeout_cycles)
    ));
  endtask
endclass
