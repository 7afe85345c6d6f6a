// Window entries of the commit unit: what dispatch and the units' done reports tell commit about
// each tag. Dispatch writes an entry whole, a done report its status, and faults, interrupt stops
// and fault-only-first trims their cause, vstart and tval over one shared bus. Commit reads the
// candidate's entry as one result, and every entry's charge and flags.
module bv_commit_entry
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
#(
    parameter bv_cfg_t Cfg      = BvDefaultCfg,
    parameter type     uop_t    = bv_uop_t,
    parameter type     done_t   = bv_done_t,
    parameter type     iss2cm_t = bv_iss2cm_t,
    parameter type     info_t   = bv_cm_info_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input logic    disp_valid_i,
    // Commit reads a few fields of the micro-op
    // verilator lint_off UNUSEDSIGNAL
    input uop_t    disp_uop_i,
    // verilator lint_on UNUSEDSIGNAL
    input iss2cm_t iss2cm_i,

    // Done reports and load read errors
    input done_t [  NumUnits-1:0] done_i,
    input logic  [Cfg.Window-1:0] valid_i,
    input logic  [tag_w(Cfg)-1:0] head_i,
    input logic                   err_record_i,
    input logic  [tag_w(Cfg)-1:0] err_record_tag_i,
    input logic  [           9:0] err_record_elem_i,
    input logic  [          63:0] err_record_tval_i,

    // Entries as commit reads them
    output info_t                          info_o       [Cfg.Window],
    input  logic          [tag_w(Cfg)-1:0] cand_i,
    input  logic                           cand_err_i,                 // a precise read error on it
    output bv_cm_result_t                  cand_result_o,
    output logic          [           4:0] head_fflags_o,
    output logic                           head_vxsat_o,

    // Stop bus, for the check that a lost report is flushed
    output logic                  stop_valid_o,
    output logic                  stop_lost_o,
    output logic                  stop_exc_o,
    output logic [tag_w(Cfg)-1:0] stop_tag_o
);

  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned TagW = tag_w(Cfg);

  typedef logic [TagW-1:0] tag_t;

  // Completion status of an entry
  typedef struct packed {
    logic       exc;
    logic       intr;
    logic       trim;
    logic [4:0] fflags;
    logic       vxsat;
  } status_t;

  info_t          info_q   [Window];
  status_t        status_q [Window];
  logic    [ 5:0] cause_q  [Window];
  logic    [ 9:0] stop_q   [Window];
  logic    [63:0] value_q  [Window];
  tag_t           disp_tag;

  assign disp_tag = disp_uop_i.tag;

  // Faults, interrupt stops and fault-only-first trims share one write bus into the window for
  // their cause, vstart and tval. When two units report in one cycle the oldest tag takes the
  // bus. The younger report is lost, which is safe only because the winner is then an exception
  // whose response will flush the loser, or is itself being killed. Kills are not looked at
  // here, to keep the commit response handshake off this path. Only uncommitted tags report
  // stops and a kill takes every uncommitted tag from some point on, so a killed winner means
  // killed losers, and writing a dead entry does no harm.
  logic                stop_valid;
  logic                stop_exc;
  tag_t                stop_tag;
  logic [         5:0] stop_cause;
  logic [         9:0] stop_vstart;
  logic [        63:0] stop_tval;
  logic [NumUnits-1:0] stop_req;
  logic [NumUnits-1:0] stop_sel;

  tag_t [NumUnits-1:0] stop_ages;

  // The oldest requester is found by comparing every pair at once, not along a chain
  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      stop_req[u] = done_i[u].valid && valid_i[done_i[u].tag] &&
          (done_i[u].exc || done_i[u].intr || done_i[u].vl_trim);
      stop_ages[u] = tag_t'(done_i[u].tag - head_i);
    end
    for (int u = 0; u < NumUnits; u++) begin
      stop_sel[u] = stop_req[u];
      for (int v = 0; v < NumUnits; v++) begin
        if (stop_req[v] && ((stop_ages[v] < stop_ages[u]) ||
                            ((stop_ages[v] == stop_ages[u]) && (v < u)))) begin
          stop_sel[u] = 1'b0;
        end
      end
    end
    stop_valid = |stop_req;
    stop_exc = 1'b0;
    stop_tag = '0;
    stop_cause = '0;
    stop_vstart = '0;
    stop_tval = '0;
    for (int u = 0; u < NumUnits; u++) begin
      if (stop_sel[u]) begin
        stop_exc = stop_exc | done_i[u].exc;
        stop_tag = stop_tag | done_i[u].tag;
        stop_cause = stop_cause | done_i[u].cause;
        stop_vstart = stop_vstart | done_i[u].vstart;
        stop_tval = stop_tval | done_i[u].tval;
      end
    end
  end

  assign stop_valid_o = stop_valid;
  assign stop_lost_o  = (stop_req & ~stop_sel) != '0;
  assign stop_exc_o   = stop_exc;
  assign stop_tag_o   = stop_tag;

  // Entry contents
  always_ff @(posedge clk_i) begin
    if (disp_valid_i) begin
      info_q[disp_tag] <= '{
          long_op: disp_uop_i.long_op,
          mem_safe: iss2cm_i.mem_safe,
          fof: iss2cm_i.fof,
          returns_scalar: disp_uop_i.returns_scalar,
          res_kind: iss2cm_i.res_kind,
          vs_dirty: iss2cm_i.vs_dirty,
          charge: iss2cm_i.charge,
          store_run: iss2cm_i.store_run,
          vl: disp_uop_i.vl,
          vstart: disp_uop_i.vstart,
          keep_vstart: iss2cm_i.keep_vstart,
          set_vtype: iss2cm_i.set_vtype,
          new_vtype: iss2cm_i.vtype,
          set_vl: iss2cm_i.set_vl,
          new_vl: iss2cm_i.vl,
          set_vxrm: iss2cm_i.set_vxrm,
          new_vxrm: iss2cm_i.vxrm,
          set_vstart: iss2cm_i.set_vstart,
          new_vstart: iss2cm_i.vstart,
          set_vxsat: iss2cm_i.set_vxsat,
          new_vxsat: iss2cm_i.vxsat,
          clr_buserr: iss2cm_i.clr_buserr
      };
      status_q[disp_tag] <= '{exc: iss2cm_i.dec_done.exc, default: '0};
      cause_q[disp_tag] <= iss2cm_i.dec_done.cause;
      stop_q[disp_tag] <= iss2cm_i.dec_done.vstart;
      value_q[disp_tag] <= iss2cm_i.dec_done.exc ? iss2cm_i.dec_done.tval : iss2cm_i.dec_done.res;
    end
    for (int u = 0; u < NumUnits; u++) begin
      if (done_i[u].valid && valid_i[done_i[u].tag]) begin
        status_q[done_i[u].tag] <= '{
            exc: done_i[u].exc,
            intr: done_i[u].intr,
            trim: done_i[u].vl_trim,
            fflags: done_i[u].fflags,
            vxsat: done_i[u].vxsat
        };
      end
    end
    if (err_record_i) begin
      cause_q[err_record_tag_i] <= CauseLoadAccess;
      stop_q[err_record_tag_i]  <= err_record_elem_i;
      value_q[err_record_tag_i] <= err_record_tval_i;
    end
    if (stop_valid) begin
      cause_q[stop_tag] <= stop_cause;
      stop_q[stop_tag]  <= stop_vstart;
      if (stop_exc) begin
        value_q[stop_tag] <= stop_tval;
      end
    end

    // Only the mask unit (vcpop, vfirst) and the permute unit (vmv.x.s, vfmv.f.s) return scalars
    if (done_i[UnitMask].valid && done_i[UnitMask].res_valid && valid_i[done_i[UnitMask].tag]) begin
      value_q[done_i[UnitMask].tag] <= done_i[UnitMask].res;
    end
    if (done_i[UnitPerm].valid && done_i[UnitPerm].res_valid && valid_i[done_i[UnitPerm].tag]) begin
      value_q[done_i[UnitPerm].tag] <= done_i[UnitPerm].res;
    end
  end

  // Reads
  assign info_o = info_q;
  assign head_fflags_o = status_q[head_i].fflags;
  assign head_vxsat_o = status_q[head_i].vxsat;
  assign cand_result_o = '{
          exc:
          status_q[cand_i].exc
          || (
          cand_err_i && !status_q[cand_i].intr && !status_q[cand_i].trim
          ),
          intr: status_q[cand_i].intr,
          trim: status_q[cand_i].trim,
          cause: cause_q[cand_i],
          vstart: stop_q[cand_i],
          fflags: status_q[cand_i].fflags,
          vxsat: status_q[cand_i].vxsat,
          value: value_q[cand_i]
      };

`ifndef SYNTHESIS
  a_one_stop_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_valid |-> $onehot(stop_sel));
`endif

endmodule
