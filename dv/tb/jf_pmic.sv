module jf_pmic (
    input  logic clk,
    input  logic rst_n,
    input  logic pin,
    output logic ack
);

  import jf_tb_pkg::*;

  longint sample = 0;
  longint this_edge = -3;
  bit last_pin = 0;
  bit last_ack = 0;
  longint run = 0;
  logic ack_auto;

  // the current low period is an error indication and needs an acknowledge
  bit in_assert = 1;
  bit need_rise = 1;
  longint ack_rise_sample = -1000;

  // toggle checks apply after a release in toggling mode
  bit toggling = 0;
  bit short_high = 0;
  bit long_high_flagged = 0;

  longint raise_at = -1;
  longint drop_at = -1;

  // a minimum written on the release edge applies to the next assertion only
  int unsigned min_history[3] = '{0, 0, 0};
  int unsigned min_now;

  initial begin
    ack_auto = 0;
    pmic_cfg.ack_delay = 6;
    pmic_cfg.ack_enable = 1;
    pmic_cfg.ack_hold = 0;
    pmic_cfg.reack_on_fall = 1;
    pmic_cfg.ack_manual = 0;
    pmic_cfg.ack_level = 0;
    pmic_defaults();
  end

  assign ack = pmic_cfg.ack_manual ? pmic_cfg.ack_level : ack_auto;

  function automatic void start_assertion();
    in_assert = 1;
    need_rise = 1;
    drop_at = -1;
    raise_at = -1;
    pmic_assertions++;
  endfunction

  function automatic void note_phase(longint length);
    longint dev;
    pmic_phases++;
    pmic_last_phase = length;
    dev = length - longint'(pmic_cfg.half);
    if (dev < 0) dev = -dev;
    if (dev > pmic_phase_dev_max) pmic_phase_dev_max = dev;
  endfunction

  // Reset asserts the pin and restores the block's pin settings. An acknowledge given before
  // or during the reset answers nothing, so the new assertion needs its own rise.
  always @(negedge rst_n) begin
    pmic_defaults();
    toggling = 0;
    short_high = 0;
    start_assertion();
  end

  always @(posedge clk) begin
    sample++;
    this_edge = rst_n ? edge_num + 1 : -3;
    min_now = pmic_cfg.min_low;
    foreach (min_history[k]) if (min_history[k] < min_now) min_now = min_history[k];
    min_history = '{pmic_cfg.min_low, min_history[0], min_history[1]};

    // a rise counts once the block has sampled the acknowledge low on edge 0 or later
    if (ack && !last_ack) begin
      pmic_acks++;
      if (in_assert && need_rise && this_edge >= 1) begin
        need_rise = 0;
        ack_rise_sample = sample;
        pmic_acks_counted++;
      end
    end
    last_ack = ack;

    if (pmic_upset_window > 0) begin
      // the upset of a pin flop, judged once the reload has taken the pin
      pmic_upset_window--;
      if (pin == last_pin) run++;
      else run = 1;
      if (pin != last_pin && !pin) pmic_upset_glitches++;
    end else if (pin == last_pin) begin
      run++;
      if (!pin && toggling && !in_assert && run > longint'(pmic_cfg.half)) start_assertion();
      if (!pin && !toggling && !in_assert) start_assertion();
      if (pin && toggling && run > longint'(pmic_cfg.half) && !long_high_flagged) begin
        tb_error($sformatf("pmic: toggling high phase longer than %0d cycles", pmic_cfg.half));
        long_high_flagged = 1;
      end
    end else if (!pin) begin
      // fall
      if (toggling && !in_assert) begin
        if (run < longint'(pmic_cfg.half)) short_high = 1;
        else note_phase(run);
      end else if (!in_assert) begin
        start_assertion();
      end
      run = 1;
      long_high_flagged = 0;
    end else begin
      // rise
      if (in_assert) begin
        pmic_releases++;
        pmic_last_low = run;
        if (run < longint'(min_now))
          tb_error($sformatf("pmic: pin released after %0d cycles low, minimum %0d", run, min_now));
        if (need_rise) tb_error("pmic: pin released without an acknowledge since its fall");
        else if (sample - ack_rise_sample < 6)
          tb_error($sformatf(
                   "pmic: pin released %0d cycles after the acknowledge rose, at least 6 needed",
                   sample - ack_rise_sample));
        in_assert = 0;
        need_rise = 0;
        toggling = pmic_cfg.toggle;
        short_high = 0;
        raise_at = -1;
        drop_at = ack ? sample + longint'(pmic_cfg.ack_hold) : -1;
      end else if (toggling) begin
        if (run != longint'(pmic_cfg.half))
          tb_error($sformatf("pmic: toggling low phase of %0d cycles, expected %0d", run,
                             pmic_cfg.half));
        if (short_high) tb_error("pmic: toggling high phase cut short without an assertion");
        note_phase(run);
      end
      run = 1;
      short_high = 0;
    end
    last_pin = pin;

    // acknowledge scheduling
    if (in_assert && need_rise && pmic_cfg.ack_enable && !pmic_cfg.ack_manual) begin
      if (ack && pmic_cfg.reack_on_fall && drop_at < 0) drop_at = sample;
      else if (!ack && raise_at < 0) raise_at = sample + longint'(pmic_cfg.ack_delay);
    end
  end

  always @(negedge clk) begin
    if (drop_at >= 0 && sample >= drop_at) begin
      ack_auto = 0;
      drop_at  = -1;
    end else if (raise_at >= 0 && sample >= raise_at && pmic_cfg.ack_enable && rst_n &&
                 edge_num >= 0) begin
      ack_auto = 1;
      raise_at = -1;
    end
  end

endmodule
