// Types and helpers of the load-store unit
package bv_lsu_pkg;

  import bv_pkg::*;

  localparam int unsigned ElemW = 10;  // element index, 0 .. 512
  localparam int unsigned ByteW = 11;  // byte index in a register group, 0 .. 1024
  localparam int unsigned BeatW = 6;  // beat index relative to the base beat
  localparam int unsigned PpnW = 44;
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned BurstCntW = 3;  // read bursts of one access, at most 4
  localparam int unsigned FieldW = 3;  // segment field, 0 .. 7
  localparam int unsigned EgW = 7;  // physical element group
  localparam int unsigned BeatOffW = 5;  // byte in a beat of the default configuration
  localparam int unsigned SegBytes = 64;  // largest segment, 8 fields of 8 bytes
  localparam int unsigned SegByteW = 6;
  localparam int unsigned PieceW = 4;  // bytes in a piece, 1 .. 8
  localparam int unsigned VpnW = 52;

  // How an entry ends
  typedef enum logic [1:0] {
    EndNormal = 2'd0,
    EndExc    = 2'd1,
    EndIntr   = 2'd2,
    EndTrim   = 2'd3
  } bv_lsu_end_e;

  // Execution limits once translation is known
  typedef struct packed {
    logic             fault;
    logic [5:0]       cause;
    logic [63:0]      tval;
    logic [ElemW-1:0] fault_elem;
    logic [ByteW-1:0] r0;          // first byte accessed
    logic [ByteW-1:0] rlim;        // end of the bytes that may be written
    logic             none;        // nothing to access
  } bv_lsu_limit_t;

  // Pre-translation queue entry
  typedef struct packed {
    // from the uop
    logic [UopTagW-1:0]   tag;
    logic                 store;
    logic                 masked;
    logic                 fof;
    logic [1:0]           eew;           // data EEW, log2 bytes
    // element path
    logic                 elem;          // strided, indexed or segment access
    logic                 indexed;
    logic [FieldW-1:0]    nf;
    logic [1:0]           ieew;          // index EEW, log2 bytes
    logic [63:0]          stride;
    logic [EgW-1:0]       vs2_eg0;
    logic [2:0]           field_log;     // EGs per field, log2
    logic [ElemW-1:0]     vstart;
    logic [ElemW-1:0]     evl;
    logic [63:0]          base;
    logic [EgW-1:0]       eg0;           // physical EG of element 0
    logic [UopCntW-1:0]   st_cnt;
    // byte geometry in register order
    logic                 empty;         // no element in vstart .. evl - 1
    logic [ByteW-1:0]     rs;            // first byte, vstart << eew
    logic [ByteW-1:0]     re;            // end byte, evl << eew
    logic                 two_pages;     // the range touches two pages
    logic [ByteW-1:0]     split;         // first byte in the second page
    logic [63:0]          lo;            // virtual byte range for ordering checks
    logic [63:0]          hi;
    // mask check
    logic                 prepped;
    logic                 act_a;         // first page holds an active element
    logic                 act_b;
    logic [ElemW-1:0]     first_a;       // first active element
    logic [ElemW-1:0]     first_b;       // first active element touching the second page
    // translation
    logic [1:0]           sent;
    logic [1:0]           got;
    logic [1:0][PpnW-1:0] ppn;
    logic [1:0]           page_fault;
    logic [1:0]           access_fault;
    // ordering and progress
    logic                 ready;         // translated and ordering waits met
    logic                 safe_seen;     // the safe pointer has passed it
    logic                 aborting;
    logic                 issued;        // bursts handed to the memory interface, or stopped
    logic                 stopped;       // stopped early by an abort
    logic [BeatW-1:0]     last_req;      // last beat requested, valid once a beat was requested
    logic                 any_req;
    logic [BurstCntW-1:0] bursts;        // read bursts sent
    logic [BurstCntW-1:0] landed;        // read bursts whose last beat arrived
    logic                 land_seen;     // reported to commit as landed
    logic                 finished;
    bv_lsu_end_e          result;
    logic [ElemW-1:0]     vstart_out;
    bv_lsu_limit_t        lim;           // set when the entry becomes ready
  } bv_lsu_entry_t;


  // Element-path instruction as the engine takes it
  typedef struct packed {
    logic [UopTagW-1:0] tag;
    logic               store;
    logic               indexed;
    logic               masked;
    logic               fof;
    logic [FieldW-1:0]  nf;
    logic [1:0]         deew;
    logic [1:0]         ieew;
    logic [ElemW-1:0]   vstart;
    logic [ElemW-1:0]   evl;
    logic [63:0]        base;
    logic [63:0]        stride;
    logic [EgW-1:0]     vd_eg0;
    logic [EgW-1:0]     vs2_eg0;
    logic [2:0]         field_log;
  } bv_lsu_einst_t;

  // Engine view of an element-path entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bv_lsu_einst_t make_einst(bv_lsu_entry_t e);
    bv_lsu_einst_t i;
    i.tag       = e.tag;
    i.store     = e.store;
    i.indexed   = e.indexed;
    i.masked    = e.masked;
    i.fof       = e.fof;
    i.nf        = e.nf;
    i.deew      = e.eew;
    i.ieew      = e.ieew;
    i.vstart    = e.vstart;
    i.evl       = e.evl;
    i.base      = e.base;
    i.stride    = e.stride;
    i.vd_eg0    = e.eg0;
    i.vs2_eg0   = e.vs2_eg0;
    i.field_log = e.field_log;
    return i;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One single-beat access of the element path: a whole element field, or the part of one on
  // one side of a beat boundary
  typedef struct packed {
    logic [ElemW-1:0]    seg;      // element or segment index
    logic                first;    // first piece of its segment
    logic                last;     // last piece of its segment
    logic [63:0]         va;
    logic [PieceW-1:0]   size;
    logic                newpage;  // takes the next translation
    logic [EgW-1:0]      eg;       // register EG of the field
    logic [BeatOffW-1:0] rb;       // first byte in that EG
    logic [SegByteW-1:0] sb;       // first byte in the segment buffer
  } bv_lsu_piece_t;

  // Translation of a page
  typedef struct packed {
    logic [PpnW-1:0] ppn;
    logic            page_fault;
    logic            access_fault;
  } bv_lsu_page_t;

  // Byte rotation towards index 0 by amount bytes
  function automatic logic [255:0] rot_down(logic [255:0] data, logic [4:0] amount,
                                            int unsigned bytes);
    logic [255:0] res;
    res = '0;
    for (int i = 0; i < 32; i++) begin
      if (i < int'(bytes)) begin
        res[i*8+:8] = data[((i+int'(amount))&(int'(bytes)-1))*8+:8];
      end
    end
    return res;
  endfunction

  // Byte rotation away from index 0
  function automatic logic [255:0] rot_up(logic [255:0] data, logic [4:0] amount,
                                          int unsigned bytes);
    logic [255:0] res;
    res = '0;
    for (int i = 0; i < 32; i++) begin
      if (i < int'(bytes)) begin
        res[i*8+:8] = data[((i+int'(bytes)-int'(amount))&(int'(bytes)-1))*8+:8];
      end
    end
    return res;
  endfunction

  function automatic logic [31:0] rot_down_be(logic [31:0] be, logic [4:0] amount,
                                              int unsigned bytes);
    logic [31:0] res;
    res = '0;
    for (int i = 0; i < 32; i++) begin
      if (i < int'(bytes)) begin
        res[i] = be[(i+int'(amount))&(int'(bytes)-1)];
      end
    end
    return res;
  endfunction

  function automatic logic [31:0] rot_up_be(logic [31:0] be, logic [4:0] amount,
                                            int unsigned bytes);
    logic [31:0] res;
    res = '0;
    for (int i = 0; i < 32; i++) begin
      if (i < int'(bytes)) begin
        res[i] = be[(i+int'(bytes)-int'(amount))&(int'(bytes)-1)];
      end
    end
    return res;
  endfunction

  // Byte enables of element group k in register order: bytes in rs .. rlim - 1 whose element
  // is active
  function automatic logic [31:0] eg_byte_enable(
      logic [511:0] v0, logic [BeatW-1:0] k, logic [ByteW-1:0] rs, logic [ByteW-1:0] rlim,
      logic [1:0] eew, logic masked, int unsigned beat_shift);
    logic [     31:0] be;
    logic [    511:0] slice;
    logic [ByteW-1:0] first;
    first = ByteW'(k) << beat_shift;
    slice = v0 >> (first >> eew);
    be = '0;
    for (int i = 0; i < (1 << beat_shift); i++) begin
      logic [ByteW-1:0] r;
      r = first + ByteW'(i);
      be[i] = (r >= rs) && (r < rlim) && (!masked || slice[i>>eew]);
    end
    return be;
  endfunction

  function automatic logic [5:0] fault_cause(logic store, logic page_fault);
    if (page_fault) begin
      return store ? CauseStorePage : CauseLoadPage;
    end
    return store ? CauseStoreAccess : CauseLoadAccess;
  endfunction

  // Limits of an entry whose translations are all in
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bv_lsu_limit_t entry_limit(bv_lsu_entry_t e);
    bv_lsu_limit_t             l;
    logic          [ByteW-1:0] r_end;
    logic          [ByteW-1:0] fb_byte;
    logic          [     63:0] tval_b;
    l = '0;
    l.r0 = e.act_a ? e.rs : e.split;
    r_end = (!e.two_pages || e.act_b) ? e.re : e.split;
    l.rlim = r_end;
    if (e.act_a && (e.page_fault[0] || e.access_fault[0])) begin
      l.fault      = 1'b1;
      l.cause      = fault_cause(e.store, e.page_fault[0]);
      l.fault_elem = e.first_a;
      l.tval       = e.base + 64'(ByteW'(e.first_a) << e.eew);
      l.rlim       = l.r0;
    end else if (e.act_b && (e.page_fault[1] || e.access_fault[1])) begin
      fb_byte      = ByteW'(e.first_b) << e.eew;
      tval_b       = e.base + 64'(fb_byte);
      l.fault      = 1'b1;
      l.cause      = fault_cause(e.store, e.page_fault[1]);
      l.fault_elem = e.first_b;
      l.tval       = (fb_byte < e.split) ? e.base + 64'(e.split) : tval_b;
      l.rlim       = (fb_byte < e.split) ? fb_byte : e.split;
    end
    l.none = e.empty || (!e.act_a && !e.act_b) || (l.rlim <= l.r0);
    return l;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
