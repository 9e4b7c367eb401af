module jf_lbist_seq_checker #(
    parameter integer CHAIN_LEN_W = 10,
    parameter integer PATTERN_W   = 20
) (
    clk,
    rst_n,
    phase,
    shift_div,
    se_settle,
    capture,
    chain_len,
    patterns,
    start,
    stop,
    clk_en,
    scan_en,
    step,
    sample,
    compact,
    done,
    pattern_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [LB_SEQ_W-1:0] phase;
  input logic [LB_SHIFT_DIV_W-1:0] shift_div;
  input logic [LB_SE_SETTLE_W-1:0] se_settle;
  input logic [LB_CAPTURE_W-1:0] capture;
  input logic [CHAIN_LEN_W-1:0] chain_len;
  input logic [PATTERN_W-1:0] patterns;
  input logic start;
  input logic stop;
  input logic clk_en;
  input logic scan_en;
  input logic step;
  input logic sample;
  input logic compact;
  input logic done;
  input logic [PATTERN_W-1:0] pattern_done;

  localparam integer COUNT_W = 40;

  wire shift_pulse = clk_en && scan_en;
  wire last_window = done && phase == LB_SEQ_SHIFT;
  wire capture_pulse = clk_en && !scan_en;

  // session figures by the test-time formula
  wire [COUNT_W-1:0] loads = COUNT_W'(patterns) + 1;
  wire [COUNT_W-1:0] load_cycles = COUNT_W'(chain_len) * COUNT_W'(shift_div);
  wire [COUNT_W-1:0] test_cycles = COUNT_W'(se_settle) + 1 + loads * load_cycles +
      COUNT_W'(patterns) * (2 * COUNT_W'(se_settle) + COUNT_W'(capture) + 1);

  logic [COUNT_W-1:0] elapsed;
  logic [COUNT_W-1:0] shifts;
  logic [COUNT_W-1:0] compacts;
  logic [COUNT_W-1:0] load_shifts;
  logic [COUNT_W-1:0] since_shift;
  logic [COUNT_W-1:0] since_scan_en;
  logic [COUNT_W-1:0] capture_run;
  logic scan_en_prev;
  logic clk_en_prev;
  logic capture_prev;
  logic sample_due;
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed       <= '0;
      shifts        <= '0;
      compacts      <= '0;
      load_shifts   <= '0;
      since_shift   <= '0;
      since_scan_en <= '0;
      capture_run   <= '0;
      scan_en_prev  <= 1'b0;
      clk_en_prev   <= 1'b0;
      capture_prev  <= 1'b0;
      sample_due    <= 1'b0;
      running       <= 1'b0;
    end else begin
      running       <= start || (running && !stop && !last_window);
      elapsed       <= start ? COUNT_W'(1) : elapsed + 1'b1;
      shifts        <= start ? '0 : shifts + COUNT_W'(sample);
      compacts      <= start ? '0 : compacts + COUNT_W'(compact);
      load_shifts   <= (phase != LB_SEQ_SHIFT) ? '0 : load_shifts + COUNT_W'(shift_pulse);
      since_shift   <= shift_pulse ? '0 : since_shift + 1'b1;
      since_scan_en <= (scan_en != scan_en_prev) ? '0 : since_scan_en + 1'b1;
      capture_run   <= capture_pulse ? capture_run + 1'b1 : '0;
      scan_en_prev  <= scan_en;
      clk_en_prev   <= clk_en;
      capture_prev  <= capture_pulse;
      sample_due    <= sample && !stop;
    end
  end

  // cycles since scan enable last changed, counting this one
  wire [COUNT_W-1:0] settled = (scan_en != scan_en_prev) ? '0 : since_scan_en + 1'b1;

  /* verilator lint_off SYNCASYNCNET */

  a_pulse_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clk_en || phase == LB_SEQ_SHIFT || phase == LB_SEQ_CAPTURE)
  else $error("CUT clock enabled in sequencer phase %0d", phase);

  // scan enable changes inside SETUP and the settle after capture
  a_scan_en_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phase != LB_SEQ_SHIFT || scan_en) &&
      (!(phase == LB_SEQ_SETTLE_CAPTURE || phase == LB_SEQ_CAPTURE) || !scan_en))
  else $error("scan enable %0d in sequencer phase %0d", scan_en, phase);

  // no pulse on the edge scan enable changes, nor within SE_SETTLE edges after it
  a_no_pulse_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) scan_en == scan_en_prev || !clk_en_prev)
  else $error("CUT pulse on the edge scan enable changed");

  a_settle :
  assert property (@(posedge clk) disable iff (!rst_n) !clk_en || settled >= COUNT_W'(se_settle))
  else
    $error("CUT pulse %0d cycles after scan enable changed, SE_SETTLE is %0d", settled, se_settle);

  a_shift_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(shift_pulse && load_shifts != 0) || since_shift + 1 == COUNT_W'(shift_div))
  else $error("shift pulses %0d apart, SHIFT_DIV is %0d", since_shift + 1, shift_div);

  a_load_length :
  assert property (@(posedge clk) disable iff (!rst_n) !($past(
      phase
  ) == LB_SEQ_SHIFT && phase != LB_SEQ_SHIFT && !$past(
      stop
  )) || load_shifts == COUNT_W'(chain_len))
  else $error("a load of %0d shift pulses, CHAIN_LEN is %0d", load_shifts, chain_len);

  a_capture_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_prev && !capture_pulse && !$past(
      stop
  )) || capture_run == COUNT_W'(capture))
  else $error("%0d consecutive capture pulses, CAPTURE_PULSES is %0d", capture_run, capture);

  // the scan-out sample is on the pulse, the step and the compaction one cycle later
  a_sample_on_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sample == shift_pulse)
  else $error("scan-out sample %0d with shift pulse %0d", sample, shift_pulse);

  a_step_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) step == sample_due)
  else $error("PRPG step %0d a cycle after sample %0d", step, sample_due);

  a_compact_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !compact || sample_due)
  else $error("compaction without a sample in the cycle before");

  a_first_load_not_compacted :
  assert property (@(posedge clk) disable iff (!rst_n) !compact || shifts > COUNT_W'(chain_len))
  else $error("compaction during the first load, after %0d shift pulses", shifts);

  // at the end of TEST every word is in
  a_session_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last_window || (shifts == loads * COUNT_W'(chain_len) &&
                compacts + COUNT_W'(compact) == COUNT_W'(patterns) * COUNT_W'(chain_len)))
  else $error("done after %0d shift pulses and %0d compactions", shifts, compacts);

  a_test_time :
  assert property (@(posedge clk) disable iff (!rst_n) !last_window || elapsed == test_cycles)
  else $error("done %0d cycles after start, the formula gives %0d", elapsed, test_cycles);

  a_done_in_session :
  assert property (@(posedge clk) disable iff (!rst_n) !last_window || running)
  else $error("done outside a session");

  a_done_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      done || phase == LB_SEQ_SETUP || phase == LB_SEQ_SHIFT || phase == LB_SEQ_SETTLE_CAPTURE ||
      phase == LB_SEQ_CAPTURE || phase == LB_SEQ_SETTLE_SHIFT)
  else $error("done low in sequencer phase %0d", phase);

  a_pattern_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      start
  ) ? pattern_done == 0 : (pattern_done == $past(
      pattern_done
  ) || pattern_done == $past(
      pattern_done
  ) + 1'b1))
  else $error("patterns done went from %0d to %0d", $past(pattern_done), pattern_done);

endmodule
