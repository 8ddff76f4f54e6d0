// Clock-gate controller

class avc_ce_model;
  localparam int CHANNELS = NUM_FUS + NUM_LANES;

  avc_knobs knobs;

  // Acknowledge levels, FUs first, then lanes
  logic [CHANNELS-1:0] ack;
  logic [CHANNELS-1:0] req_seen;
  int wait_left[CHANNELS];

  // Delay of the next move on a channel, or -1 for a random one
  int next_delay[CHANNELS];

  // Occasional slow answers, off unless a test sets them
  int long_pct;
  int long_max = 40;

  // Moves against the handshake rules, sent in the next driven cycle
  bit illegal_pending[CHANNELS];
  int illegal_cycle[CHANNELS];
  int illegal_sent;

  // Counts
  int cycle;
  int moves;

  function new(avc_knobs knobs);
    this.knobs = knobs;
    ack = '0;
    req_seen = '0;
    foreach (wait_left[i]) begin
      wait_left[i] = -1;
      next_delay[i] = -1;
      illegal_cycle[i] = -1;
    end
  endfunction

  static function string channel_name(int channel);
    if (channel < NUM_FUS) return $sformatf("FU %0d (%s)", channel, op_class_e'(channel));
    return $sformatf("lane %0d", channel - NUM_FUS);
  endfunction

  // Flip an acknowledge against the rules once its request matches it
  function void send_illegal(int channel);
    illegal_pending[channel] = 1'b1;
  endfunction

  function void drive(ref avc_in_t in);
    for (int i = 0; i < CHANNELS; i++) begin
      if (!illegal_pending[i] || req_seen[i] !== ack[i]) continue;
      ack[i] = ~ack[i];
      wait_left[i] = -1;
      illegal_pending[i] = 1'b0;
      illegal_cycle[i] = cycle;
      illegal_sent++;
      $display("cycle %0d: clock-gate controller %s acknowledge of %s against the handshake", cycle,
               ack[i] ? "raises" : "drops", channel_name(i));
    end
    in.fu_ce_ack = ack[NUM_FUS-1:0];
    in.lane_ce_ack = ack[CHANNELS-1:NUM_FUS];
  endfunction

  function int draw_delay(int channel);
    int delay;
    if (next_delay[channel] >= 0) begin
      delay = next_delay[channel];
      next_delay[channel] = -1;
      return delay;
    end
    if (long_pct > 0 && chance(long_pct)) return urange(int'(knobs.ce_delay_max) + 1, long_max);
    return urange(0, int'(knobs.ce_delay_max));
  endfunction

  // Follow a request level that holds for the drawn delay. A request that returns to the
  // acknowledge level before then cancels the move, which only a reset can cause, so a
  // handshake cut by reset ends with the acknowledge low.
  function void observe(avc_out_t out);
    logic [CHANNELS-1:0] req;
    req = {out.lane_ce_req, out.fu_ce_req};
    for (int i = 0; i < CHANNELS; i++) begin
      if (req[i] === ack[i] || req[i] === 1'bx || req[i] === 1'bz) begin
        wait_left[i] = -1;
      end else if (wait_left[i] < 0) begin
        wait_left[i] = draw_delay(i);
      end
      if (wait_left[i] == 0) begin
        ack[i] = req[i];
        wait_left[i] = -1;
        moves++;
      end else if (wait_left[i] > 0) begin
        wait_left[i]--;
      end
    end
    req_seen = req;
    cycle++;
  endfunction

  // Acknowledge moves still owed
  function bit busy();
    foreach (wait_left[i]) if (wait_left[i] >= 0 || illegal_pending[i]) return 1'b1;
    return 1'b0;
  endfunction
endclass
