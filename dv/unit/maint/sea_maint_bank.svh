// bank stand-in: takes line operations with random ready and answers done after a random delay
class sea_maint_bank;
  virtual sea_bank_op_if vif;
  virtual sea_regs_tb_if tb;
  int unsigned id;
  int unsigned ready_percent = 100;
  bit stalled;
  int unsigned min_delay = 1;
  int unsigned max_delay = 12;

  line_op_t received[$];
  longint unsigned taken_cycle[$];
  longint unsigned done_due[$];
  int unsigned done_sent;

  function new(virtual sea_bank_op_if vif, virtual sea_regs_tb_if tb, int unsigned id);
    this.vif = vif;
    this.tb  = tb;
    this.id  = id;
  endfunction

  function void clear();
    received.delete();
    taken_cycle.delete();
    done_due.delete();
    done_sent = 0;
  endfunction

  function void idle();
    vif.ready       <= 1'b0;
    vif.done        <= 1'b0;
    vif.done_source <= OP_SRC_MAINT;
    vif.done_error  <= 1'b0;
  endfunction

  // drives ready and done like flops, one done a cycle
  task drive();
    forever begin
      @(posedge tb.clk);
      if (!tb.rst_n) begin
        idle();
        done_due.delete();
        continue;
      end
      vif.ready <= !stalled && ($urandom_range(99) < ready_percent);
      if (done_due.size() != 0 && done_due[0] <= sea_tb_report::cycle) begin
        void'(done_due.pop_front());
        vif.done <= 1'b1;
        done_sent++;
      end else begin
        vif.done <= 1'b0;
      end
      vif.done_source <= OP_SRC_MAINT;
      vif.done_error  <= 1'b0;
    end
  endtask

  // handshakes sampled mid-cycle
  task monitor();
    forever begin
      @(negedge tb.clk);
      if (tb.rst_n && vif.valid === 1'b1 && vif.ready === 1'b1) begin
        received.push_back(vif.op);
        taken_cycle.push_back(sea_tb_report::cycle);
        done_due.push_back(sea_tb_report::cycle + $urandom_range(max_delay, min_delay));
        done_due.sort();
      end
    end
  endtask

  task start();
    idle();
    fork
      drive();
      monitor();
    join_none
  endtask
endclass
