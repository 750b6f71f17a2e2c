// bank and device memory unit (d build): device-bias miss reads and their fill beats,
// device memory line writes from the victim buffer, their cancel and their done
interface sea_devmem_bank_if;
  import sea_pkg::*;

  // miss read of a device-bias line
  logic                    rd_valid;
  logic                    rd_ready;
  logic [ LINE_ADDR_W-1:0] rd_line;
  logic [  MSHR_IDX_W-1:0] rd_mshr;

  // fill beats, beat 0 then beat 1 of one line; the bank takes a beat in a cycle in which no
  // link data beat enters it
  logic                    fill_valid;
  logic                    fill_ready;
  logic                    fill_beat;
  logic [  MSHR_IDX_W-1:0] fill_mshr;
  logic                    fill_poison;
  logic [      BEAT_W-1:0] fill_data;

  // victim and maintenance writes, beat 0 then beat 1 of one victim entry
  logic                    wr_valid;
  logic                    wr_ready;
  logic [ LINE_ADDR_W-1:0] wr_line;
  logic [VICTIM_IDX_W-1:0] wr_victim;
  logic                    wr_beat;
  logic                    wr_poison;
  logic [      BEAT_W-1:0] wr_data;

  // a snoop took the victim's data: drop the write if it has not been issued
  logic                    cancel_valid;
  logic [VICTIM_IDX_W-1:0] cancel_victim;

  // one done per accepted write, after its write response or its cancel
  logic                    wr_done;
  logic [VICTIM_IDX_W-1:0] wr_done_victim;
  logic                    wr_done_cancelled;

  modport bank(
      output rd_valid,
      input rd_ready,
      output rd_line,
      output rd_mshr,
      input fill_valid,
      output fill_ready,
      input fill_beat,
      input fill_mshr,
      input fill_poison,
      input fill_data,
      output wr_valid,
      input wr_ready,
      output wr_line,
      output wr_victim,
      output wr_beat,
      output wr_poison,
      output wr_data,
      output cancel_valid,
      output cancel_victim,
      input wr_done,
      input wr_done_victim,
      input wr_done_cancelled
  );
  modport dev(
      input rd_valid,
      output rd_ready,
      input rd_line,
      input rd_mshr,
      output fill_valid,
      input fill_ready,
      output fill_beat,
      output fill_mshr,
      output fill_poison,
      output fill_data,
      input wr_valid,
      output wr_ready,
      input wr_line,
      input wr_victim,
      input wr_beat,
      input wr_poison,
      input wr_data,
      input cancel_valid,
      input cancel_victim,
      output wr_done,
      output wr_done_victim,
      output wr_done_cancelled
  );
  modport mon(
      input rd_valid,
      input rd_ready,
      input rd_line,
      input rd_mshr,
      input fill_valid,
      input fill_ready,
      input fill_beat,
      input fill_mshr,
      input fill_poison,
      input fill_data,
      input wr_valid,
      input wr_ready,
      input wr_line,
      input wr_victim,
      input wr_beat,
      input wr_poison,
      input wr_data,
      input cancel_valid,
      input cancel_victim,
      input wr_done,
      input wr_done_victim,
      input wr_done_cancelled
  );
endinterface
