module ost_build_checker #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned TABLE_W = 5,
    parameter int unsigned READ_DEPTH = 8,
    parameter int unsigned WRITE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic start,
    input logic start_absolute,
    input logic curve_start,
    input logic cal_reset,
    input logic curve_clear,
    input logic curve_done,
    input logic curve_valid,
    input logic curve_write,
    input logic [CODE_W-2:0] curve_addr,
    input logic busy,
    input logic done,
    input ost_pkg::result_e result,
    input logic [CODE_W-1:0] span_low,

    input logic write_valid,
    input logic write_ready,
    input logic [CODE_W-2:0] write_addr,
    input logic [2*ost_pkg::ENTRY_W-1:0] write_data,
    input logic read_valid,
    input logic read_ready,
    input logic [TABLE_W-1:0] read_table,
    input logic [CODE_W-2:0] read_addr,

    input logic old_push,
    input logic [$clog2(READ_DEPTH+1)-1:0] old_count,
    input logic old_pop,
    input logic pair_push,
    input logic [$clog2(WRITE_DEPTH+1)-1:0] write_count,
    input logic [$clog2(2*WRITE_DEPTH+1)-1:0] credit,

    input logic match_valid,
    input logic match_ready,
    input logic [CODE_W-1:0] match_code
);

  localparam int unsigned WORDS = 2 ** (CODE_W - 1);

  // table port handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && write_valid && !write_ready && !abort |=> write_valid && $stable(
      {write_addr, write_data}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && read_valid && !read_ready && !abort |=> read_valid && $stable(
      {read_table, read_addr}
  ));

  // one write at most every other cycle
  assert property (@(posedge clk) disable iff (!rst_n) write_valid && write_ready |=> !write_valid);

  // queues and entry credit
  assert property (@(posedge clk) disable iff (!rst_n)
      old_push |-> 32'(old_count) < READ_DEPTH || old_pop);
  assert property (@(posedge clk) disable iff (!rst_n) pair_push |-> 32'(write_count) < WRITE_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit) <= 2 * WRITE_DEPTH);

  // words in address order, every word once per build
  logic [CODE_W-1:0] written;
  logic [CODE_W-1:0] next_match;
  logic opening_match;
  logic absolute_build;
  logic curve_running;
  logic [CODE_W-1:0] curve_written;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || (start && !busy)) begin
      written <= '0;
    end else if (write_valid && write_ready) begin
      written <= written + CODE_W'(1);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || abort)
      write_valid |-> CODE_W'(write_addr) == written && 32'(written) < WORDS);
  assert property (@(posedge clk) disable iff (!rst_n || abort) done |-> 32'(written) == WORDS);
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> result inside {ost_pkg::RESULT_OK, ost_pkg::RESULT_NON_MONOTONIC,
                              ost_pkg::RESULT_INL_LIMIT});
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !busy && !write_valid);

  // matches taken in code order from the low edge of the span
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      absolute_build <= 1'b0;
    end else if (start && !busy) begin
      absolute_build <= start_absolute;
    end
  end

  // matches, or levels from code 1 in absolute mode, in code order
  always_ff @(posedge clk) begin
    if (!rst_n || abort || (start && !busy)) begin
      opening_match <= 1'b1;
      next_match <= '0;
    end else if (match_valid && match_ready) begin
      opening_match <= 1'b0;
      next_match <= match_code + CODE_W'(1);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || abort)
      match_valid && match_ready && busy && !curve_running
      |-> match_code == (opening_match ? (absolute_build ? CODE_W'(1) : span_low) : next_match));

  // no reads of the current table in absolute mode
  assert property (@(posedge clk) disable iff (!rst_n) busy && absolute_build |-> !read_valid);

  // curve pass: every pair once in address order, curve invalid until the end, busy through
  // the calibration reset

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      curve_running <= 1'b0;
      curve_written <= '0;
    end else if (curve_start && !cal_reset && !start && !busy) begin
      curve_running <= 1'b1;
      curve_written <= '0;
    end else begin
      if (curve_write) begin
        curve_written <= curve_written + CODE_W'(1);
      end
      if (curve_done) begin
        curve_running <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) curve_write |-> curve_running);
  assert property (@(posedge clk) disable iff (!rst_n)
      curve_write |-> CODE_W'(curve_addr) == curve_written && 32'(curve_written) < WORDS);
  assert property (@(posedge clk) disable iff (!rst_n)
      curve_done |-> curve_running && 32'(curve_written) == WORDS);
  assert property (@(posedge clk) disable iff (!rst_n) curve_done |=> !curve_done);
  assert property (@(posedge clk) disable iff (!rst_n) curve_running && !curve_done |-> busy);
  assert property (@(posedge clk) disable iff (!rst_n)
      curve_running && !curve_done |=> !curve_valid || curve_done);
  assert property (@(posedge clk) disable iff (!rst_n) curve_done |-> curve_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && curve_running && cal_reset |=> busy || curve_done);
  assert property (@(posedge clk) disable iff (!rst_n) curve_clear |-> !curve_running);
  assert property (@(posedge clk) disable iff (!rst_n) curve_clear |=> !curve_valid);

endmodule

bind ost_build ost_build_checker #(
    .CODE_W     (CODE_W),
    .TABLE_W    (TABLE_W),
    .READ_DEPTH (READ_DEPTH),
    .WRITE_DEPTH(WRITE_DEPTH)
) u_build_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .start         (ctrl.start),
    .start_absolute(ctrl.mode == ost_pkg::MODE_ABSOLUTE),
    .curve_start   (ctrl.curve_start),
    .cal_reset     (ctrl.cal_reset),
    .curve_clear   (ctrl.curve_clear),
    .curve_done    (ctrl.curve_done),
    .curve_valid   (ctrl.curve_valid),
    .curve_write   (curve_write),
    .curve_addr    (curve_addr),
    .busy          (ctrl.busy),
    .done          (ctrl.done),
    .result        (ctrl.result),
    .span_low      (span_low),
    .write_valid   (table_port.write_valid),
    .write_ready   (table_port.write_ready),
    .write_addr    (table_port.write_addr),
    .write_data    (table_port.write_data),
    .read_valid    (table_port.read_valid),
    .read_ready    (table_port.read_ready),
    .read_table    (table_port.read_table),
    .read_addr     (table_port.read_addr),
    .old_push      (old_push),
    .old_count     (read_stored),
    .old_pop       (old_pop),
    .pair_push     (pair_push),
    .write_count   (write_count),
    .credit        (credit),
    .match_valid   (match.valid),
    .match_ready   (match.ready),
    .match_code    (match.code)
);
