// Types between the load-store unit and the memory interface
package bv_mem_pkg;

  // Widths of the default configuration, of which the reduced one uses the low bits
  localparam int unsigned MemDataW = 256;
  localparam int unsigned MemStrbW = MemDataW / 8;
  localparam int unsigned MemBurstW = 4;  // beats minus one, at most 16 beats
  localparam int unsigned MemBeatW = 6;  // beat of a burst within its load

  // Write error, for the syndrome
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [1:0]  resp;
    logic [63:0] addr;
  } bv_buserr_t;

  // Load-store unit to memory interface
  typedef struct packed {
    // read burst, beat-aligned physical address, never crossing 4 KiB
    logic ar_valid;
    logic [63:0] ar_addr;
    logic [MemBurstW-1:0] ar_len;
    logic [bv_pkg::UopTagW-1:0] ar_tag;
    logic [MemBeatW-1:0] ar_beat;  // first beat of the burst, counted from the load's base beat
    // in-order read data
    logic r_ready;
    // write burst and its data beats, in program order
    logic aw_valid;
    logic [63:0] aw_addr;
    logic [MemBurstW-1:0] aw_len;
    logic w_valid;
    logic [MemDataW-1:0] w_data;
    logic [MemStrbW-1:0] w_strb;
    logic w_last;
    // tags flushed this cycle
    logic [(1 << bv_pkg::UopTagW)-1:0] kill;
  } bv_lsu2mem_t;

  // Memory interface to load-store unit
  typedef struct packed {
    logic                       ar_ready;    // a read ID and len + 1 LROB slots are free
    logic                       aw_ready;
    logic                       w_ready;     // room for two more beats, as w_valid has no handshake
    logic                       r_valid;     // next beat in allocation order
    logic [MemDataW-1:0]        r_data;
    logic [bv_pkg::UopTagW-1:0] r_tag;
    logic                       r_err;       // SLVERR or DECERR
    logic [1:0]                 r_resp;
    logic                       b_done;      // one write burst completed, in program order
    logic                       w_idle;      // no AW or beat held, and every AW sent had its WLAST
    logic                       ar_settled;  // no read held behind the AR being offered
    logic                       land;        // the last beat of a live read burst arrived
    logic [bv_pkg::UopTagW-1:0] land_tag;
    // beat waiting right behind r_valid's, the next one out once that is taken, from the
    // registers that took it at its R handshake
    logic                       r_next;
    logic [bv_pkg::UopTagW-1:0] r_next_tag;
    logic                       r_next_err;
    // a live R beat with SLVERR or DECERR arrived in the cycle before
    logic                       rerr;
    logic [bv_pkg::UopTagW-1:0] rerr_tag;
    logic [MemBeatW-1:0]        rerr_beat;
    logic [1:0]                 rerr_resp;
  } bv_mem2lsu_t;

endpackage
