// Sparse byte memory, page attributes and the test log

// Pass and fail counts with the mismatch list
class bv_tb_log;
  int unsigned passed;
  int unsigned failed;
  int unsigned skipped;
  string       mismatches[$];
  int unsigned max_print      = 200;

  function void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      mismatches.push_back(what);
      if (mismatches.size() <= max_print) $display("MISMATCH %0d: %s", failed, what);
    end
  endfunction

  function void error(string what);
    check(0, what);
  endfunction

  function void note(string what);
    $display("NOTE: %s", what);
  endfunction

  function void summary();
    if (mismatches.size() != 0) begin
      $display("Mismatch list (%0d):", mismatches.size());
      foreach (mismatches[i]) if (i < max_print) $display("  %0d. %s", i + 1, mismatches[i]);
    end
    if (skipped != 0)
      $display(
          "Values not compared because the reference value is unknown (FP without a trace value, or a register never written): %0d",
          skipped
      );
  endfunction
endclass

typedef class bv_tb_pages;

// Bytes never written read as a hash of their physical address, identical in every model
class bv_tb_mem;
  byte unsigned data[longint unsigned];
  // set for a memory held by virtual address, so unwritten bytes follow the page map
  bv_tb_pages xlate;
  bit unknown[longint unsigned];
  bit log_writes;
  byte unsigned wlog[longint unsigned][$];
  bit wlog_unknown[longint unsigned][$];

  static function byte unsigned fill(longint unsigned addr);
    longint unsigned h;
    h = addr * 64'h9e3779b97f4a7c15;
    h = h ^ (h >> 29);
    return h[7:0];
  endfunction

  function byte unsigned rd(longint unsigned addr);
    if (data.exists(addr)) return data[addr];
    return fill(xlate == null ? addr : xlate.pa(addr));
  endfunction

  function bit known(longint unsigned addr);
    return !unknown.exists(addr);
  endfunction

  function void wr(longint unsigned addr, byte unsigned value, bit is_known = 1);
    data[addr] = value;
    if (is_known) unknown.delete(addr);
    else unknown[addr] = 1;
    if (log_writes) begin
      wlog[addr].push_back(value);
      wlog_unknown[addr].push_back(!is_known);
    end
  endfunction

  function longint unsigned rd_n(longint unsigned addr, int bytes);
    longint unsigned v = 0;
    for (int b = bytes - 1; b >= 0; b--) v = (v << 8) | rd(addr + b);
    return v;
  endfunction

  function void wr_n(longint unsigned addr, int bytes, longint unsigned v);
    for (int b = 0; b < bytes; b++) wr(addr + b, 8'(v >> (8 * b)));
  endfunction

  function void reset_log();
    wlog.delete();
    wlog_unknown.delete();
  endfunction
endclass

// Page mapping and fault injection shared by the TLB model and the reference model
class bv_tb_pages;
  longint unsigned map[longint unsigned];
  // fault kinds: 1 page fault, 2 access fault; separate for loads and stores
  int ld_fault[longint unsigned];
  int st_fault[longint unsigned];
  bit disabled;

  function longint unsigned ppn(longint unsigned vpn);
    if (map.exists(vpn)) return map[vpn];
    return vpn & 64'hfff_ffff_ffff;
  endfunction

  function longint unsigned pa(longint unsigned va);
    return (ppn(va >> 12) << 12) | (va & 64'hfff);
  endfunction

  function int fault(longint unsigned va, bit store);
    longint unsigned vpn = va >> 12;
    if (disabled) return 0;
    if (store) return st_fault.exists(vpn) ? st_fault[vpn] : 0;
    return ld_fault.exists(vpn) ? ld_fault[vpn] : 0;
  endfunction

  function void set_fault(longint unsigned va, bit store, int kind);
    if (store) st_fault[va>>12] = kind;
    else ld_fault[va>>12] = kind;
  endfunction

  function void clear(longint unsigned va);
    ld_fault.delete(va >> 12);
    st_fault.delete(va >> 12);
  endfunction

  function void clear_all();
    ld_fault.delete();
    st_fault.delete();
  endfunction
endclass
