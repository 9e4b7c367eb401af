// the system's reset or power controller that lends the CUT to jf_lbist
class jf_lbist_system;

  typedef enum int {
    ANSWER,  // raise the acknowledge after a delay, drop it after test_req_o falls
    NEVER,   // never acknowledge
    DROP     // acknowledge, then take the CUT back after drop_after cycles
  } mode_t;

  virtual jf_lbist_tb_if vif;
  mode_t mode = ANSWER;
  int unsigned rise_min = 1;
  int unsigned rise_max = 8;
  int unsigned fall_min = 1;
  int unsigned fall_max = 8;
  int unsigned drop_after = 50;

  // A test that pulses the acknowledge for one cycle turns off the check that test mode rises
  // only while the CUT is lent, and checks the rise itself.
  bit check_lent = 1;

  // events at the pins, as edges whose following cycle shows the new value
  longint req_rise = -1;
  longint req_fall = -1;
  longint ack_rise = -1;
  longint ack_fall = -1;
  int unsigned grants = 0;
  int unsigned drops = 0;
  int unsigned requests = 0;

  int countdown = -1;
  int granted_for = 0;
  bit last_req = 0;
  bit last_test_mode = 0;
  logic [15:0] sampled = '0;

  function new(virtual jf_lbist_tb_if vif);
    this.vif = vif;
    vif.test_ack = 0;
  endfunction

  function int unsigned draw(int unsigned lo, int unsigned hi);
    return hi > lo ? $urandom_range(hi, lo) : lo;
  endfunction

  // a new mode takes effect at the next request
  function void set_mode(mode_t m, int unsigned lo = 1, int unsigned hi = 8);
    mode = m;
    rise_min = lo;
    rise_max = hi;
  endfunction

  // the acknowledge is driven at falling edges of clk, so the synchronizer latency is exact
  task run();
    forever begin
      @(negedge vif.clk);
      step();
    end
  endtask

  bit reset_seen = 0;

  // nothing is judged before rst_n has been low once, because the outputs start random
  function void step();
    bit req;
    if (!vif.rst_n) reset_seen = 1;
    if (!reset_seen) return;
    req = vif.test_req === 1'b1;

    // protocol seen from the system: a request only rises on a low acknowledge, and the CUT
    // goes into test mode only while it is lent
    if (req && !last_req) begin
      requests++;
      req_rise = cycle;
      if (vif.test_ack) tb_error("system: test_req_o rose while test_ack_i was high");
      countdown = (mode == NEVER) ? -1 : int'(draw(rise_min, rise_max));
    end
    if (!req && last_req) begin
      req_fall = cycle;
      countdown = vif.test_ack ? int'(draw(fall_min, fall_max)) : -1;
    end
    // SETUP at edge E needs the acknowledge sampled high at E - 3
    sampled = {sampled[14:0], vif.test_ack === 1'b1};
    if (check_lent && vif.rst_n && vif.cut_test_mode && !last_test_mode && !(req && sampled[3]))
      tb_error("system: cut_test_mode_o rose while the CUT was not lent");

    // acknowledge
    if (countdown > 0) countdown--;
    else if (countdown == 0) begin
      countdown = -1;
      if (req && !vif.test_ack) begin
        vif.test_ack = 1;
        ack_rise = cycle;
        grants++;
        granted_for = 0;
      end else if (!req && vif.test_ack) begin
        vif.test_ack = 0;
        ack_fall = cycle;
      end
    end
    if (req && vif.test_ack) begin
      granted_for++;
      if (mode == DROP && granted_for == int'(drop_after)) begin
        vif.test_ack = 0;
        ack_fall = cycle;
        drops++;
      end
    end
    last_req = req;
    last_test_mode = vif.cut_test_mode === 1'b1;
  endfunction

  // the acknowledge forced by a test, outside the protocol
  function void force_ack(bit value);
    vif.test_ack = value;
    if (value) ack_rise = cycle;
    else ack_fall = cycle;
    countdown = -1;
  endfunction

endclass
