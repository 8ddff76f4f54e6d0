// Clock-gate controller: four-phase acknowledge after a random delay

class avc_ce_model;
  avc_knobs knobs;
  logic [NUM_FUS+NUM_LANES-1:0] ack;
  int wait_left[NUM_FUS+NUM_LANES];

  function new(avc_knobs knobs);
    this.knobs = knobs;
    ack = '0;
    foreach (wait_left[i]) wait_left[i] = -1;
  endfunction

  function void drive(ref avc_in_t in);
    in.fu_ce_ack = ack[NUM_FUS-1:0];
    in.lane_ce_ack = ack[NUM_FUS+NUM_LANES-1:NUM_FUS];
  endfunction

  // Acknowledge follows a request level that has held for the drawn delay
  function void observe(avc_out_t out);
    logic [NUM_FUS+NUM_LANES-1:0] req;
    req = {out.lane_ce_req, out.fu_ce_req};
    for (int i = 0; i < NUM_FUS + NUM_LANES; i++) begin
      if (req[i] === ack[i] || req[i] === 1'bx || req[i] === 1'bz) begin
        wait_left[i] = -1;
      end else if (wait_left[i] < 0) begin
        wait_left[i] = urange(0, int'(knobs.ce_delay_max));
      end
      if (wait_left[i] == 0) begin
        ack[i] = req[i];
        wait_left[i] = -1;
      end else if (wait_left[i] > 0) begin
        wait_left[i]--;
      end
    end
  endfunction
endclass
