// TLB model

typedef struct {
  lookup_id_t id;
  logic [VPN_W-1:0] vpn;
  bit store;
  int asked;
  int due;
} mau_lookup_t;

class mau_tlb_model;
  mau_page_map map;
  mau_scoreboard sb;
  int cycle;

  // Latency and backpressure
  int ready_pct = 100;
  int hit_pct = 70;
  int miss_min = 4;
  int miss_max = 30;
  bit hold;

  mau_lookup_t owed[$];
  bit outstanding[NUM_LOOKUPS];
  bit known_pages[logic [VPN_W-1:0]];
  bit offered;
  tlb_req_t offer;

  // Figures: the latest request and the answer cycle of each page
  int requests;
  int responses;
  int response_cycles[logic [VPN_W-1:0]];
  int last_request_cycle = -1;

  function new(mau_page_map map, mau_scoreboard sb);
    this.map = map;
    this.sb = sb;
  endfunction

  function bit idle();
    return owed.size() == 0;
  endfunction

  function void reset();
    owed.delete();
    offered = 1'b0;
    foreach (outstanding[i]) outstanding[i] = 1'b0;
  endfunction

  function void drive(ref mau_in_t in);
    int pick[$];
    in.tlb_req_ready = chance(ready_pct);
    in.tlb_rsp_valid = 1'b0;
    in.tlb_rsp = random_tlb_rsp_t();
    if (hold) return;
    foreach (owed[i]) if (owed[i].due <= cycle) pick.push_back(i);
    if (pick.size() > 0) begin
      int i = pick[urange(0, pick.size() - 1)];
      mau_page_t page = map.get(owed[i].vpn);
      in.tlb_rsp_valid = 1'b1;
      in.tlb_rsp.id = owed[i].id;
      in.tlb_rsp.ppn = page.ppn;
      in.tlb_rsp.fault = owed[i].store ? page.store_fault : page.load_fault;
      in.tlb_rsp.access = in.tlb_rsp.fault && page.access;
    end
  endfunction

  function void observe(mau_in_t in, mau_out_t out);
    if (in.tlb_rsp_valid === 1'b1) begin
      foreach (owed[i])
        if (owed[i].id == in.tlb_rsp.id) begin
          response_cycles[owed[i].vpn] = cycle;
          outstanding[owed[i].id] = 1'b0;
          owed.delete(i);
          responses++;
          break;
        end
    end
    if (offered)
      sb.check(out.tlb_req_valid === 1'b1 && out.tlb_req === offer, "TLB request withdrawn or changed before it was taken");
    offered = out.tlb_req_valid === 1'b1 && in.tlb_req_ready !== 1'b1;
    offer = out.tlb_req;
    if (out.tlb_req_valid === 1'b1 && in.tlb_req_ready === 1'b1) accept(out.tlb_req);
  endfunction

  function void accept(tlb_req_t req);
    mau_lookup_t lookup;
    mau_page_t page = map.get(req.vpn);
    if (^req === 1'bx) begin
      sb.fail("TLB request with unknown bits");
      return;
    end
    sb.check(!outstanding[req.id], $sformatf("TLB request reuses ID %0d while its response is owed", req.id));
    sb.check(known_pages.exists(req.vpn), $sformatf("TLB request for page %h that no instruction touches", req.vpn));
    lookup.id = req.id;
    lookup.vpn = req.vpn;
    lookup.store = req.store;
    lookup.asked = cycle;
    if (page.delay >= 0) lookup.due = cycle + 1 + page.delay;
    else if (chance(hit_pct)) lookup.due = cycle + 1;
    else lookup.due = cycle + urange(miss_min, miss_max);
    outstanding[req.id] = 1'b1;
    owed.push_back(lookup);
    requests++;
    last_request_cycle = cycle;
  endfunction

  // Answer a held page from the next cycle
  function void release_page(logic [VPN_W-1:0] vpn, int delay = 0);
    map.set_delay(vpn, -1);
    foreach (owed[i]) if (owed[i].vpn == vpn) owed[i].due = cycle + 1 + delay;
  endfunction

  function bit owes(logic [VPN_W-1:0] vpn);
    foreach (owed[i]) if (owed[i].vpn == vpn) return 1'b1;
    return 1'b0;
  endfunction
endclass
