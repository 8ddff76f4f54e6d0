// Memory port model

typedef struct {
  mau_op op;
  vcu_tag_t tag;
  int due;
  bit dropped;
} mau_load_t;

class mau_mem_model;
  mau_scoreboard sb;
  int cycle;
  int ready_pct = 100;
  int return_latency = 20;
  bit willing;
  bit stray_ready;

  mau_load_t in_flight[$];
  int returned;
  int dropped;
  int access_cycles[$];
  mau_op access_ops[$];

  // Last cycle's offer, for the stability rule
  bit offered;
  mem_access_t offer;

  function new(mau_scoreboard sb);
    this.sb = sb;
  endfunction

  function bit idle();
    return in_flight.size() == 0;
  endfunction

  function void reset();
    in_flight.delete();
    offered = 1'b0;
  endfunction

  function void drive();
    willing = chance(ready_pct);
  endfunction

  // Raise ready with valid, or alone when a test breaks the handshake
  function logic ready(mau_out_t out);
    if (stray_ready && out.mem_valid !== 1'b1) return 1'b1;
    return willing && out.mem_valid === 1'b1;
  endfunction

  function void observe(mau_in_t in, mau_out_t out);
    if (out.mem_valid === 1'b1 && in.mem_ready === 1'b1) begin
      mau_op op = sb.access(out.mem);
      access_cycles.push_back(cycle);
      access_ops.push_back(op);
      if (op != null && !out.mem.store) begin
        mau_load_t load;
        load.op = op;
        load.tag = out.mem.tag;
        load.due = cycle + return_latency;
        load.dropped = 1'b0;
        in_flight.push_back(load);
      end
    end

    // An offer not taken stays until it is, unless its record was killed or stopped this cycle
    if (offered && out.mem_valid !== 1'b1 || offered && out.mem !== offer) begin
      bit excused = (in.kill_valid === 1'b1 && in.kill_mask[offer.tag])
          || (in.ans_event_valid === 1'b1 && in.ans_event.tag == offer.tag)
          || (in.irq_accept_valid === 1'b1 && in.irq_accept.tag == offer.tag);
      sb.check(excused, $sformatf("memory access for tag %0d withdrawn or changed before its transfer", offer.tag));
    end
    offered = out.mem_valid === 1'b1 && in.mem_ready !== 1'b1;
    offer = out.mem;

    // The return path drops the data of killed tags in flight
    if (in.kill_valid === 1'b1)
      foreach (in_flight[i]) if (in.kill_mask[in_flight[i].tag]) in_flight[i].dropped = 1'b1;
    while (in_flight.size() > 0 && in_flight[0].due <= cycle) begin
      mau_load_t load = in_flight.pop_front();
      if (load.dropped) begin
        dropped++;
      end else begin
        returned++;
        sb.check(!load.op.killed, $sformatf("load data of killed %s returns under tag %0d", load.op.name(),
                                            load.tag));
      end
    end
  endfunction
endclass
