// Core TLB model on the translation port

class bv_tb_tlb;
  virtual bv_tb_if vif;
  bv_tb_log        log;
  bv_tb_pages      pages;
  int              lat_min         = 2;
  int              lat_max         = 2;
  int              req_ready_pct   = 100;
  int              rsp_valid_pct   = 100;
  int              max_outstanding = 4;
  // responses held back until this cycle (long TLB misses)
  longint          hold_until;
  int              extra_delay;
  // Responses owed to flushed instructions carry this page and no fault, so that one taken for
  // the wrong request sends its access to a page that nothing maps
  longint unsigned poison_ppn      = 64'hbad_c0de;
  bit              poison_new;
  int unsigned     poisoned_taken;

  typedef struct {
    longint unsigned vpn;
    bit              store;
    bit [1:0]        id;
    longint          due;
    bit              poison;
    bit              offered;
  } req_t;

  req_t               pending  [$];
  bit           [1:0] next_id;
  // after a reset of the unit alone the next request starts a new id sequence
  bit                 any_id;
  int unsigned        requests;
  int unsigned        max_seen;
  bit                 req_fire;
  bit                 rsp_fire;
  bv_xlat_req_t       req_q;

  function new(virtual bv_tb_if tif, bv_tb_log l, bv_tb_pages p);
    vif   = tif;
    log   = l;
    pages = p;
  endfunction

  function void reset();
    pending.delete();
    poison_new = 0;
    next_id = 0;
    req_fire = 0;
    rsp_fire = 0;
  endfunction

  function void apply(longint cycle);
    if (rsp_fire) begin
      req_t done = pending.pop_front();
      if (done.poison) poisoned_taken++;
    end
    if (req_fire) begin
      req_t r;
      requests++;
      log.check(any_id || req_q.id == next_id, $sformatf(
                "translation id: stimulus request %0d, expected id %0d, seen %0d",
                requests,
                next_id,
                req_q.id
                ));
      next_id = req_q.id + 1;
      any_id = 0;
      r.vpn = req_q.vpn;
      r.store = req_q.store;
      r.id = req_q.id;
      r.poison = poison_new;
      r.offered = 0;
      r.due = cycle + lat_min + (lat_max > lat_min ? $urandom_range(lat_max - lat_min) : 0) +
          extra_delay;
      if (r.due < hold_until) r.due = hold_until;
      pending.push_back(r);
      if (pending.size() > max_seen) max_seen = pending.size();
      log.check(pending.size() <= max_outstanding, $sformatf(
                "translation requests outstanding: expected at most %0d, seen %0d",
                max_outstanding,
                pending.size()
                ));
    end
  endfunction

  function void drive(longint cycle);
    bv_xlat_rsp_t rsp = '0;
    bit valid = 0;
    if (vif.xlat_rsp_valid && !rsp_fire) begin
      valid = 1;  // held until taken
    end else if (pending.size() != 0 && pending[0].due <= cycle && $urandom_range(
            99
        ) < rsp_valid_pct) begin
      valid = 1;
    end
    if (pending.size() != 0) begin
      int kind = pages.fault(pending[0].vpn << 12, pending[0].store);
      if (pending[0].poison) kind = 0;
      rsp.ppn          = 44'(pending[0].poison ? poison_ppn : pages.ppn(pending[0].vpn));
      rsp.page_fault   = kind == 1;
      rsp.access_fault = kind == 2;
      rsp.id           = pending[0].id;
      if (valid) pending[0].offered = 1;
    end
    vif.xlat_rsp_valid = valid && pending.size() != 0;
    vif.xlat_rsp       = rsp;
    vif.xlat_req_ready = $urandom_range(99) < req_ready_pct;
  endfunction

  // Every request not yet answered, and every one taken until poison_new is cleared, belongs to
  // flushed instructions. A response already offered keeps its payload until it is taken.
  function void poison_outstanding();
    foreach (pending[i]) if (!pending[i].offered) pending[i].poison = 1;
    poison_new = 1;
  endfunction

  function void sample ();
    req_fire = vif.xlat_req_valid && vif.xlat_req_ready;
    rsp_fire = vif.xlat_rsp_valid && vif.xlat_rsp_ready;
    req_q    = vif.xlat_req;
  endfunction
endclass
