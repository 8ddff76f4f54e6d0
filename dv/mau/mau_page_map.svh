// Page map

typedef struct {
  logic [PPN_W-1:0] ppn;
  bit load_fault;
  bit store_fault;
  bit access;
  int delay;
} mau_page_t;

class mau_page_map;
  mau_page_t pages[logic [VPN_W-1:0]];
  int fault_pct;
  int access_pct;
  int store_only_pct;

  function mau_page_t get(logic [VPN_W-1:0] vpn);
    if (!pages.exists(vpn)) begin
      mau_page_t page;
      page.ppn = PPN_W'(rand64());
      page.load_fault = 1'b0;
      page.store_fault = 1'b0;
      page.access = 1'b0;
      page.delay = -1;
      if (chance(fault_pct)) begin
        page.access = chance(access_pct);
        page.store_fault = 1'b1;
        page.load_fault = page.access || !chance(store_only_pct);
      end
      pages[vpn] = page;
    end
    return pages[vpn];
  endfunction

  // Fix a page before any instruction uses it
  function void set(logic [VPN_W-1:0] vpn, bit fault, bit access = 1'b0, int delay = -1);
    mau_page_t page = get(vpn);
    page.load_fault = fault;
    page.store_fault = fault;
    page.access = fault && access;
    page.delay = delay;
    pages[vpn] = page;
  endfunction

  function void set_delay(logic [VPN_W-1:0] vpn, int delay);
    mau_page_t page = get(vpn);
    page.delay = delay;
    pages[vpn] = page;
  endfunction

  function bit faults(logic [VPN_W-1:0] vpn, bit store);
    mau_page_t page = get(vpn);
    return store ? page.store_fault : page.load_fault;
  endfunction

  function logic [PA_W-1:0] paddr(logic [VA_W-1:0] vaddr);
    mau_page_t page = get(vaddr[VA_W-1:PAGE_W]);
    return {page.ppn, vaddr[PAGE_W-1:0]};
  endfunction

  function void clear();
    pages.delete();
  endfunction
endclass
