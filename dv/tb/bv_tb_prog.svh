// Program items: what the core model executes in program order

typedef enum int {
  ItVec,     // vector or vector-CSR instruction on the issue port
  ItSst,     // scalar store
  ItSld,     // scalar load, checked against the reference memory
  ItCheck,   // barrier: wait until quiet, then compare memory and flags
  ItAbort,   // raise abort_req a number of cycles after reaching this point
  ItWait,    // barrier: wait a number of cycles after everything older retired
  ItMark,    // barrier: start of a measured region
  ItSetRef,  // reference-only: take a register value from a trace or a hand-derived result
  ItArm      // barrier: wait until quiet, then arm a fault on a page
} bv_item_kind_e;

typedef struct {
  int           vreg;
  byte unsigned bytes[];
} bv_vrec_t;

typedef struct {
  string           name;
  longint unsigned value;
} bv_crec_t;

class bv_item;
  bv_item_kind_e          kind;
  bit              [31:0] insn;
  longint unsigned        rs1;
  longint unsigned        rs2;
  bit              [ 2:0] frm;
  longint unsigned        addr;
  int                     size;
  longint unsigned        data;
  int                     cycles;
  string                  label;
  // trace expectations
  bit                     has_res;
  string                  res_kind;
  longint unsigned        res;
  bv_vrec_t               vrecs       [$];
  bv_crec_t               crecs       [$];
  // expected fflags from an independent FP implementation, where the model has none
  bit                     fflags_set;
  bit              [ 4:0] fflags_exp;
  // runtime
  bit                     injected;
  int                     tag_ld;
  int                     tag_st;
  longint                 send_cycle;
  longint                 compl_cycle;
  longint                 wait_until;
  int                     interrupts;
  // responses seen, by status (committed, exception, interrupted)
  int                     rsp_count   [3];
  longint                 rsp_first   [3];
  longint unsigned        rsp_res;

  function new(bv_item_kind_e k = ItVec);
    kind = k;
    send_cycle = -1;
    compl_cycle = -1;
    wait_until = -1;
    rsp_first = '{-1, -1, -1};
  endfunction

  function bit is_vload();
    return kind == ItVec && insn[6:0] == OpcLoadFp;
  endfunction

  function bit is_vstore();
    return kind == ItVec && insn[6:0] == OpcStoreFp;
  endfunction
endclass

// Program builder with the instruction helpers the tests use
class bv_prog;
  bv_item items[$];
  bit [2:0] frm;
  string cur_vtype = "unset";

  function bv_item v(bit [31:0] insn, longint unsigned rs1 = 0, longint unsigned rs2 = 0,
                     string label = "");
    bv_item it = new(ItVec);
    it.insn  = insn;
    it.rs1   = rs1;
    it.rs2   = rs2;
    it.frm   = frm;
    it.label = label;
    items.push_back(it);
    return it;
  endfunction

  // vsetvli with an AVL in a register, or VLMAX when avl < 0
  function void vset(int avl, int sew, int lmul_log2, bit ta = 0, bit ma = 0);
    cur_vtype = $sformatf("e%0d lmul 2^%0d avl %0d ta %0d ma %0d", sew, lmul_log2, avl, ta, ma);
    if (avl < 0) void'(v(bv_asm::vsetvli(5'd5, 5'd0, bv_asm::vtypei(sew, lmul_log2, ta, ma))));
    else void'(v(bv_asm::vsetvli(5'd5, 5'd11, bv_asm::vtypei(sew, lmul_log2, ta, ma)), avl));
  endfunction

  function void vv(bit [5:0] f6, int vd, int vs2, int vs1, bit vm = 1);
    void'(v(bv_asm::opv(f6, vm, 5'(vs2), 5'(vs1), F3Ivv, 5'(vd))));
  endfunction

  function void vx(bit [5:0] f6, int vd, int vs2, longint unsigned x, bit vm = 1);
    void'(v(bv_asm::opv(f6, vm, 5'(vs2), 5'd12, F3Ivx, 5'(vd)), x));
  endfunction

  function void vi(bit [5:0] f6, int vd, int vs2, int imm, bit vm = 1);
    void'(v(bv_asm::opv(f6, vm, 5'(vs2), 5'(imm), F3Ivi, 5'(vd))));
  endfunction

  function void mvv(bit [5:0] f6, int vd, int vs2, int vs1, bit vm = 1);
    void'(v(bv_asm::opv(f6, vm, 5'(vs2), 5'(vs1), F3Mvv, 5'(vd))));
  endfunction

  function void mvx(bit [5:0] f6, int vd, int vs2, longint unsigned x, bit vm = 1);
    void'(v(bv_asm::opv(f6, vm, 5'(vs2), 5'd12, F3Mvx, 5'(vd)), x));
  endfunction

  function void fvv(bit [5:0] f6, int vd, int vs2, int vs1, bit vm = 1);
    void'(v(bv_asm::opv(f6, vm, 5'(vs2), 5'(vs1), F3Fvv, 5'(vd))));
  endfunction

  function void fvf(bit [5:0] f6, int vd, int vs2, longint unsigned f, bit vm = 1);
    void'(v(bv_asm::opv(f6, vm, 5'(vs2), 5'd10, F3Fvf, 5'(vd)), f));
  endfunction

  function void ld(int eew, int vd, longint unsigned addr, bit vm = 1, int nf = 0);
    void'(v(bv_asm::vle(eew, 5'(vd), vm, nf), addr));
  endfunction

  function void st(int eew, int vs3, longint unsigned addr, bit vm = 1, int nf = 0);
    void'(v(bv_asm::vse(eew, 5'(vs3), vm, nf), addr));
  endfunction

  function void csrw(bit [11:0] num, longint unsigned value);
    void'(v(bv_asm::csrw(num), value));
  endfunction

  function void csrr(bit [11:0] num);
    void'(v(bv_asm::csrr(num)));
  endfunction

  function void sst(longint unsigned addr, int size, longint unsigned data);
    bv_item it = new(ItSst);
    it.addr = addr;
    it.size = size;
    it.data = data;
    items.push_back(it);
  endfunction

  function void sld(longint unsigned addr, int size);
    bv_item it = new(ItSld);
    it.addr = addr;
    it.size = size;
    items.push_back(it);
  endfunction

  function void check(string label = "");
    bv_item it = new(ItCheck);
    it.label = label;
    items.push_back(it);
  endfunction

  function void abort_after(int cycles);
    bv_item it = new(ItAbort);
    it.cycles = cycles;
    items.push_back(it);
  endfunction

  function void wait_cycles(int cycles);
    bv_item it = new(ItWait);
    it.cycles = cycles;
    items.push_back(it);
  endfunction

  function void mark(string label);
    bv_item it = new(ItMark);
    it.label = label;
    items.push_back(it);
  endfunction

  // Fault on a page, armed once everything older is done: kind 1 page fault, 2 access fault
  function void arm(longint unsigned va, bit store, int kind);
    bv_item it = new(ItArm);
    it.addr = va;
    it.data = store;
    it.size = kind;
    items.push_back(it);
  endfunction

  // Reference value of one element, for results derived by hand
  function void set_ref(int vreg, int idx, int eb, longint unsigned value);
    bv_item it = new(ItSetRef);
    it.size   = eb;
    it.cycles = idx;
    it.data   = value;
    it.addr   = vreg;
    items.push_back(it);
  endfunction
endclass
