// Interrupt abort sequence of the commit unit.
// An abort request first waits until no uncommitted tag is left (the oldest one stops at an
// element boundary and is answered as interrupted), then until the window has drained and every
// unit is idle. It then flushes decode and reports quiesced for as long as the request stays.
module bv_commit_abort (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic abort_req_i,
    input  logic cand_valid_i,
    input  logic quiet_ready_i,
    output logic active_o,
    output logic start_o,
    output logic waiting_next_o,
    output logic flush_o,
    output logic busy_o,
    output logic quiesced_o
);

  typedef enum logic [2:0] {
    AbortIdle,
    AbortWait,
    AbortDrain,
    AbortFlush,
    AbortQuiet
  } abort_state_e;

  abort_state_e state_q;
  abort_state_e state_d;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AbortIdle: begin
        if (abort_req_i) begin
          state_d = AbortWait;
        end
      end
      AbortWait: begin
        if (!cand_valid_i) begin
          state_d = AbortDrain;
        end
      end
      AbortDrain: begin
        if (quiet_ready_i) begin
          state_d = AbortFlush;
        end
      end
      AbortFlush: begin
        state_d = abort_req_i ? AbortQuiet : AbortIdle;
      end
      AbortQuiet: begin
        if (!abort_req_i) begin
          state_d = AbortIdle;
        end
      end
      default: state_d = AbortIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AbortIdle;
    end else begin
      state_q <= state_d;
    end
  end

  assign active_o = abort_req_i || (state_q != AbortIdle);
  assign start_o = abort_req_i && (state_q == AbortIdle);
  assign waiting_next_o = (state_d == AbortWait);
  assign flush_o = (state_q == AbortDrain) && quiet_ready_i;
  assign busy_o = (state_q != AbortIdle);
  assign quiesced_o = (state_q == AbortQuiet) && abort_req_i;

`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {AbortIdle, AbortWait, AbortDrain, AbortFlush, AbortQuiet});
  a_quiet_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == AbortQuiet) |-> $past(
      state_q == AbortFlush || state_q == AbortQuiet
  ));
`endif

endmodule
