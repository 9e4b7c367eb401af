module jf_lbist_cut_checker
  import jf_lbist_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cut_clk,
    input logic test_mode,
    input logic scan_en,
    input logic iso,
    input logic cut_rst_n,
    input logic tainted
);

  bit pulse = 0;

  always @(posedge cut_clk) pulse = 1;

  // edge of the last change of each control, and the values after the previous edge
  longint changed[3] = '{-1000, -1000, -1000};
  logic [2:0] last = '0;
  logic last_rst_n = 0;
  logic last_cut_rst_n = 0;

  // runs of shift and capture pulses
  bit in_shift = 0;
  bit in_capture = 0;
  int run_count = 0;
  bit run_odd = 0;
  longint last_pulse = -1000;

  task automatic end_runs(longint n);
    if (in_shift) begin
      chk_shift_runs++;
      if (chk_counts && !run_odd && run_count != chk_len)
        tb_error($sformatf("cut checker: %0d shift pulses in a load ending at edge %0d, expected %0d",
                           run_count, n, chk_len));
    end
    if (in_capture) begin
      chk_capture_runs++;
      if (chk_counts && !run_odd && run_count != chk_capture)
        tb_error($sformatf("cut checker: %0d capture pulses ending at edge %0d, expected %0d",
                           run_count, n, chk_capture));
    end
    in_shift = 0;
    in_capture = 0;
    run_count = 0;
    run_odd = 0;
  endtask

  // settle that applies to a change, 15 cycles in the hand-back after reset
  int settle_of[3] = '{1, 1, 1};
  bit boot = 1;

  // Nothing is judged before rst_n has been low once. Flops that power up with the internal
  // reset already low see no reset edge in simulation and take their reset value on the first
  // clk edge, so the clock in reset is judged from the second falling edge of reset on.
  bit reset_seen = 0;
  int reset_cycles = 0;

  always @(negedge clk) begin
    logic [2:0] now;
    longint n;
    bit p;
    bit odd;
    n = cycle;
    p = pulse;
    pulse = 0;
    if (!rst_n) reset_seen = 1;
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    now = {iso, scan_en, test_mode};
    if (p) chk_pulses++;

    if (!rst_n) begin
      in_shift = 0;
      in_capture = 0;
      run_count = 0;
      run_odd = 0;
      boot = 1;
    end

    // A change at edge E needs the CUT clock quiet at edges E to E+SE_SETTLE. Changes made by
    // the asynchronous reset do not count.
    for (int k = 0; k < 3; k++)
      if (!rst_n || !last_rst_n) changed[k] = -1000;
      else if (now[k] != last[k]) begin
        changed[k] = n;
        settle_of[k] = boot ? 15 : chk_settle;
      end
    odd = n >= chk_odd_from && n <= chk_odd_to;
    if (rst_n && p && !odd) begin
      chk_stable_checks++;
      for (int k = 0; k < 3; k++)
        if (n >= changed[k] && n <= changed[k] + longint'(settle_of[k]))
          tb_error($sformatf("cut checker: pulse at edge %0d, %s changed at edge %0d, settle %0d",
                             n, k == 0 ? "cut_test_mode_o" : k == 1 ? "cut_scan_en_o" : "cut_iso_o",
                             changed[k], settle_of[k]));
    end

    // shift pulses exactly SHIFT_DIV apart, CHAIN_LEN of them per load, and capture pulses on
    // consecutive cycles, CAPTURE_PULSES of them
    if (rst_n && p && last[0]) begin
      if (last[1]) begin
        if (in_shift && !odd && n - last_pulse != longint'(chk_shift_div))
          tb_error($sformatf("cut checker: shift pulses at edges %0d and %0d, SHIFT_DIV %0d",
                             last_pulse, n, chk_shift_div));
        in_shift = 1;
      end else begin
        if (in_capture && !odd && n - last_pulse != 1)
          tb_error($sformatf("cut checker: capture pulses at edges %0d and %0d", last_pulse, n));
        in_capture = 1;
      end
      run_count++;
      run_odd |= odd;
      last_pulse = n;
    end
    if (rst_n && (now[1] != last[1] || now[0] != last[0])) end_runs(n);

    // outside a session, and in reset, the clock pulses on every cycle
    if (rst_n && last_rst_n && last == 3'b000 && now == 3'b000
        && last_cut_rst_n && cut_rst_n) begin
      chk_functional_cycles++;
      if (!p && n == chk_skip_edge) chk_skipped++;
      else if (!p) tb_error($sformatf("cut checker: no CUT pulse at edge %0d outside a session", n));
    end
    if (reset_cycles >= 2 && !p)
      tb_error($sformatf("cut checker: no CUT pulse at edge %0d in reset", n));

    // outputs clamped while the CUT holds scan data
    if (reset_seen && tainted && !iso)
      tb_error($sformatf("cut checker: CUT outputs unclamped at edge %0d with scan data in the CUT", n));

    if (cut_rst_n && rst_n) boot = 0;
    last = now;
    last_rst_n = rst_n;
    last_cut_rst_n = cut_rst_n;
  end

endmodule
