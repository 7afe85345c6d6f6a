// Load reorder buffer. Each read burst gets a read ID and a contiguous run of slots, R beats
// land in their slots in any ID order, and beats leave strictly in allocation order.
// The slots sit in two one-port banks (even and odd). A beat that collides with a bank read
// waits in that bank's staging register, which writes the bank in the next cycle ahead of any
// read. A beat for the slot being launched bypasses the banks, and beats of killed tags are
// dropped. A live beat with an error response is also reported in the next cycle with its
// place in the load, so the LSU can have it classified before it takes the beat.
module bv_lrob #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation, one burst per cycle
    input  logic                             alloc_valid_i,
    output logic                             alloc_ready_o,
    input  logic [bv_mem_pkg::MemBurstW-1:0] alloc_len_i,
    input  logic [   bv_pkg::tag_w(Cfg)-1:0] alloc_tag_i,
    input  logic [ bv_mem_pkg::MemBeatW-1:0] alloc_beat_i,
    output logic [ $clog2(Cfg.MaxReads)-1:0] alloc_id_o,

    input logic [Cfg.Window-1:0] kill_i,

    // AXI R beats
    input logic                            beat_valid_i,
    input logic [$clog2(Cfg.MaxReads)-1:0] beat_id_i,
    input logic [   bv_pkg::dlen(Cfg)-1:0] beat_data_i,
    input logic [                     1:0] beat_resp_i,
    input logic                            beat_last_i,

    // Last beat of a live burst
    output logic                          land_valid_o,
    output logic [bv_pkg::tag_w(Cfg)-1:0] land_tag_o,

    // Live beat right behind the output, the next one out once the output is taken
    output logic                          next_valid_o,
    output logic [bv_pkg::tag_w(Cfg)-1:0] next_tag_o,
    output logic                          next_err_o,

    // Errored beat of a live burst, a cycle after it arrived
    output logic                            err_valid_o,
    output logic [  bv_pkg::tag_w(Cfg)-1:0] err_tag_o,
    output logic [bv_mem_pkg::MemBeatW-1:0] err_beat_o,
    output logic [                     1:0] err_resp_o,

    // In-order delivery
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output logic [ bv_pkg::dlen(Cfg)-1:0] out_data_o,
    output logic [bv_pkg::tag_w(Cfg)-1:0] out_tag_o,
    output logic [                   1:0] out_resp_o
);

  localparam int unsigned DataW = bv_pkg::dlen(Cfg);
  localparam int unsigned Slots = Cfg.LrobDepth;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned BankWords = Slots / 2;
  localparam int unsigned BankAddrW = SlotW - 1;
  localparam int unsigned Runs = Cfg.MaxReads;
  localparam int unsigned IdW = $clog2(Runs);
  localparam int unsigned LenW = bv_mem_pkg::MemBurstW;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutPtrW = 2;
  localparam int unsigned TagW = bv_pkg::tag_w(Cfg);
  localparam int unsigned BeatW = bv_mem_pkg::MemBeatW;

  typedef enum logic [1:0] {
    SrcBank0,
    SrcBank1,
    SrcBypass
  } src_e;

  // Run table, indexed by read ID and allocated and retired in ID order
  logic [    Runs-1:0][    SlotW-1:0] run_base_q;
  logic [    Runs-1:0][       LenW:0] run_cnt_q;
  logic [    Runs-1:0][     LenW-1:0] run_len_q;
  logic [    Runs-1:0][     TagW-1:0] run_tag_q;
  logic [    Runs-1:0][    BeatW-1:0] run_beat_q;
  logic [    Runs-1:0]                run_killed_q;
  logic [       IdW:0]                run_wr_q;
  logic [       IdW:0]                run_rd_q;
  logic [       IdW:0]                run_count;
  logic                               run_full;
  logic                               run_empty;

  // Slot pointers and presence
  logic [     SlotW:0]                slot_alloc_q;
  logic [     SlotW:0]                slot_launch_q;
  logic [     SlotW:0]                slot_used;
  logic [   Slots-1:0]                slot_vld_q;
  logic [   Slots-1:0][          1:0] slot_resp_q;
  logic [    LenW-1:0]                launch_idx_q;

  // Staging registers, one per bank
  logic [         1:0]                stage_vld_q;
  logic [         1:0][    SlotW-1:0] stage_slot_q;
  logic [         1:0][    DataW-1:0] stage_data_q;

  // Launch stage, one beat between the banks and the output queue
  logic                               inf_vld_q;
  src_e                               inf_src_q;
  logic [    TagW-1:0]                inf_tag_q;
  logic                               inf_killed_q;
  logic [         1:0]                inf_resp_q;
  logic [   DataW-1:0]                byp_q;

  // Output queue
  logic [OutDepth-1:0][    DataW-1:0] oq_data_q;
  logic [OutDepth-1:0][     TagW-1:0] oq_tag_q;
  logic [OutDepth-1:0]                oq_killed_q;
  logic [OutDepth-1:0][          1:0] oq_resp_q;
  logic [ OutPtrW-1:0]                oq_rd_q;
  logic [ OutPtrW-1:0]                oq_wr_q;
  logic [ OutPtrW-1:0]                oq_cnt_q;

  // Bank ports
  logic [         1:0]                bank_req;
  logic [         1:0]                bank_we;
  logic [         1:0][BankAddrW-1:0] bank_addr;
  logic [         1:0][    DataW-1:0] bank_wdata;
  logic [         1:0][    DataW-1:0] bank_rdata;

  // Allocation
  logic                               alloc;
  logic [     SlotW:0]                slot_free;

  // Incoming beat
  logic                               beat_killed;
  logic [   SlotW-1:0]                beat_slot;
  logic                               beat_bank;
  logic                               beat_taken;
  logic                               beat_store;

  // Launch
  logic [     IdW-1:0]                launch_run;
  logic [   SlotW-1:0]                launch_slot;
  logic                               launch_bank;
  logic                               launch_killed;
  logic                               launch_space;
  logic                               launch_in_stage;
  logic                               launch_drop;
  logic                               launch_ram;
  logic                               launch_stage;
  logic                               launch_bypass;
  logic                               launch_go;
  logic                               launch_last;

  // Output side
  logic                               cand_valid;
  logic                               cand_killed;
  logic [   DataW-1:0]                cand_data;
  logic [    TagW-1:0]                cand_tag;
  logic [         1:0]                cand_resp;
  logic                               out_pop;
  logic                               oq_push;
  logic [   DataW-1:0]                inf_data;
  logic                               inf_killed;

  function automatic logic [OutPtrW-1:0] oq_next(logic [OutPtrW-1:0] ptr);
    return (ptr == OutPtrW'(OutDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Allocation
  assign run_count = run_wr_q - run_rd_q;
  assign run_full = (run_count == (IdW + 1)'(Runs));
  assign run_empty = (run_count == '0);
  assign slot_used = slot_alloc_q - slot_launch_q;
  assign slot_free = (SlotW + 1)'(Slots) - slot_used;
  assign alloc_ready_o = !run_full && (slot_free > (SlotW + 1)'(alloc_len_i));
  assign alloc = alloc_valid_i && !run_full && (slot_free > (SlotW + 1)'(alloc_len_i));
  assign alloc_id_o = run_wr_q[IdW-1:0];

  // Incoming beat
  assign beat_slot = run_base_q[beat_id_i] + SlotW'(run_cnt_q[beat_id_i]);
  assign beat_bank = beat_slot[0];
  assign beat_killed = run_killed_q[beat_id_i] || kill_i[run_tag_q[beat_id_i]];


  // Burst complete
  logic beat_final;

  assign beat_final   = (run_cnt_q[beat_id_i] == (LenW + 1)'(run_len_q[beat_id_i]));
  assign land_valid_o = beat_valid_i && !beat_killed && beat_final;
  assign land_tag_o   = run_tag_q[beat_id_i];

  // Error report of a live beat
  logic             err_q;
  logic [ TagW-1:0] err_tag_q;
  logic [BeatW-1:0] err_beat_q;
  logic [      1:0] err_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= 1'b0;
      err_tag_q  <= '0;
      err_beat_q <= '0;
      err_resp_q <= '0;
    end else begin
      err_q <= beat_valid_i && !beat_killed && beat_resp_i[1];
      if (beat_valid_i) begin
        err_tag_q  <= run_tag_q[beat_id_i];
        err_beat_q <= run_beat_q[beat_id_i] + BeatW'(run_cnt_q[beat_id_i]);
        err_resp_q <= beat_resp_i;
      end
    end
  end

  assign err_valid_o     = err_q && !kill_i[err_tag_q];
  assign err_tag_o       = err_tag_q;
  assign err_beat_o      = err_beat_q;
  assign err_resp_o      = err_resp_q;

  // Launch in allocation order
  assign launch_run      = run_rd_q[IdW-1:0];
  assign launch_slot     = slot_launch_q[SlotW-1:0];
  assign launch_bank     = launch_slot[0];
  assign launch_killed   = run_killed_q[launch_run] || kill_i[run_tag_q[launch_run]];
  assign launch_space    = ({1'b0, oq_cnt_q} + OutPtrW'(inf_vld_q)) < (OutPtrW + 1)'(OutDepth);
  assign launch_in_stage = stage_vld_q[launch_bank] && (stage_slot_q[launch_bank] == launch_slot);
  assign launch_last     = (launch_idx_q == run_len_q[launch_run]);

  always_comb begin
    logic beat_here;
    beat_here     = beat_valid_i && (beat_slot == launch_slot) && !run_empty;
    launch_drop   = 1'b0;
    launch_ram    = 1'b0;
    launch_stage  = 1'b0;
    launch_bypass = 1'b0;
    if (!run_empty) begin
      if (launch_killed) begin
        launch_drop = slot_vld_q[launch_slot] || beat_here;
      end else if (launch_space) begin
        if (slot_vld_q[launch_slot]) begin
          if (launch_in_stage) begin
            launch_stage = 1'b1;
          end else begin
            // A full staging register owns its bank this cycle
            launch_ram = !stage_vld_q[launch_bank];
          end
        end else if (beat_here) begin
          launch_bypass = 1'b1;
        end
      end
    end
  end

  assign launch_go = launch_drop || launch_ram || launch_stage || launch_bypass;

  assign beat_taken = beat_valid_i && (beat_slot == launch_slot) && !run_empty
                      && !slot_vld_q[launch_slot] && (launch_drop || launch_bypass);
  assign beat_store = beat_valid_i && !beat_taken && !beat_killed;

  // Bank port use: staging drain first, then the launch read, then a new beat
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_req[b]   = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = '0;
      bank_wdata[b] = stage_data_q[b];
      if (stage_vld_q[b]) begin
        bank_req[b]  = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = stage_slot_q[b][SlotW-1:1];
      end else if (launch_ram && (launch_bank == 1'(b))) begin
        bank_req[b]  = 1'b1;
        bank_addr[b] = launch_slot[SlotW-1:1];
      end else if (beat_store && (beat_bank == 1'(b))) begin
        bank_req[b]   = 1'b1;
        bank_we[b]    = 1'b1;
        bank_addr[b]  = beat_slot[SlotW-1:1];
        bank_wdata[b] = beat_data_i;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    bv_ram_1rw #(
        .Words(BankWords),
        .Width(DataW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Run table and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_wr_q      <= '0;
      run_rd_q      <= '0;
      run_cnt_q     <= '0;
      run_base_q    <= '0;
      run_len_q     <= '0;
      run_tag_q     <= '0;
      run_beat_q    <= '0;
      run_killed_q  <= '0;
      slot_alloc_q  <= '0;
      slot_launch_q <= '0;
      launch_idx_q  <= '0;
      slot_vld_q    <= '0;
      slot_resp_q   <= '0;
    end else begin
      for (int r = 0; r < Runs; r++) begin
        if (kill_i[run_tag_q[r]]) begin
          run_killed_q[r] <= 1'b1;
        end
      end

      if (alloc) begin
        run_base_q[run_wr_q[IdW-1:0]]   <= slot_alloc_q[SlotW-1:0];
        run_cnt_q[run_wr_q[IdW-1:0]]    <= '0;
        run_len_q[run_wr_q[IdW-1:0]]    <= alloc_len_i;
        run_tag_q[run_wr_q[IdW-1:0]]    <= alloc_tag_i;
        run_beat_q[run_wr_q[IdW-1:0]]   <= alloc_beat_i;
        run_killed_q[run_wr_q[IdW-1:0]] <= kill_i[alloc_tag_i];
        run_wr_q                        <= run_wr_q + 1'b1;
        slot_alloc_q                    <= slot_alloc_q + (SlotW + 1)'(alloc_len_i) + 1'b1;
      end

      if (beat_valid_i) begin
        run_cnt_q[beat_id_i] <= run_cnt_q[beat_id_i] + 1'b1;
        if (!beat_taken) begin
          slot_vld_q[beat_slot]  <= 1'b1;
          slot_resp_q[beat_slot] <= beat_resp_i;
        end
      end

      if (launch_go) begin
        slot_vld_q[launch_slot] <= 1'b0;
        slot_launch_q           <= slot_launch_q + 1'b1;
        if (launch_last) begin
          launch_idx_q <= '0;
          run_rd_q     <= run_rd_q + 1'b1;
        end else begin
          launch_idx_q <= launch_idx_q + 1'b1;
        end
      end
    end
  end

  // Staging registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_vld_q  <= '0;
      stage_slot_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (stage_vld_q[b]) begin
          stage_vld_q[b] <= 1'b0;
        end
        if (beat_store && (beat_bank == 1'(b)) && (stage_vld_q[b]
            || (launch_ram && (launch_bank == 1'(b))))) begin
          stage_vld_q[b]  <= 1'b1;
          stage_slot_q[b] <= beat_slot;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 2; b++) begin
      if (beat_store && (beat_bank == 1'(b)) && (stage_vld_q[b]
          || (launch_ram && (launch_bank == 1'(b))))) begin
        stage_data_q[b] <= beat_data_i;
      end
    end
  end

  // Launch stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inf_vld_q    <= 1'b0;
      inf_src_q    <= SrcBypass;
      inf_tag_q    <= '0;
      inf_killed_q <= 1'b0;
      inf_resp_q   <= '0;
    end else begin
      inf_vld_q    <= launch_ram || launch_stage || launch_bypass;
      inf_resp_q   <= launch_bypass ? beat_resp_i : slot_resp_q[launch_slot];
      inf_tag_q    <= run_tag_q[launch_run];
      inf_killed_q <= 1'b0;
      if (launch_ram) begin
        inf_src_q <= launch_bank ? SrcBank1 : SrcBank0;
      end else begin
        inf_src_q <= SrcBypass;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch_stage) begin
      byp_q <= stage_data_q[launch_bank];
    end else if (launch_bypass) begin
      byp_q <= beat_data_i;
    end
  end

  always_comb begin
    unique case (inf_src_q)
      SrcBank0: inf_data = bank_rdata[0];
      SrcBank1: inf_data = bank_rdata[1];
      default:  inf_data = byp_q;
    endcase
  end

  assign inf_killed = inf_killed_q || kill_i[inf_tag_q];

  // Output queue, fall-through from the launch stage when empty
  always_comb begin
    if (oq_cnt_q != '0) begin
      cand_valid  = 1'b1;
      cand_data   = oq_data_q[oq_rd_q];
      cand_tag    = oq_tag_q[oq_rd_q];
      cand_killed = oq_killed_q[oq_rd_q] || kill_i[oq_tag_q[oq_rd_q]];
      cand_resp   = oq_resp_q[oq_rd_q];
    end else begin
      cand_valid  = inf_vld_q;
      cand_data   = inf_data;
      cand_tag    = inf_tag_q;
      cand_killed = inf_killed;
      cand_resp   = inf_resp_q;
    end
  end

  // Beat behind the output: the second queue entry, or the launch stage behind one entry
  always_comb begin
    logic [OutPtrW-1:0] second;
    second = oq_next(oq_rd_q);
    if (oq_cnt_q >= OutPtrW'(2)) begin
      next_valid_o = !oq_killed_q[second] && !kill_i[oq_tag_q[second]];
      next_tag_o   = oq_tag_q[second];
      next_err_o   = oq_resp_q[second][1];
    end else begin
      next_valid_o = (oq_cnt_q == OutPtrW'(1)) && inf_vld_q && !inf_killed;
      next_tag_o   = inf_tag_q;
      next_err_o   = inf_resp_q[1];
    end
  end

  assign out_valid_o = cand_valid && !cand_killed;
  assign out_data_o  = cand_data;
  assign out_tag_o   = cand_tag;
  assign out_resp_o  = cand_resp;
  assign out_pop     = cand_valid && (cand_killed || out_ready_i);
  assign oq_push     = inf_vld_q && !((oq_cnt_q == '0) && out_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oq_rd_q     <= '0;
      oq_wr_q     <= '0;
      oq_cnt_q    <= '0;
      oq_tag_q    <= '0;
      oq_killed_q <= '0;
      oq_resp_q   <= '0;
    end else begin
      for (int e = 0; e < OutDepth; e++) begin
        if (kill_i[oq_tag_q[e]]) begin
          oq_killed_q[e] <= 1'b1;
        end
      end
      if (oq_push) begin
        oq_tag_q[oq_wr_q]    <= inf_tag_q;
        oq_killed_q[oq_wr_q] <= inf_killed;
        oq_resp_q[oq_wr_q]   <= inf_resp_q;
        oq_wr_q              <= oq_next(oq_wr_q);
      end
      if (out_pop && (oq_cnt_q != '0)) begin
        oq_rd_q <= oq_next(oq_rd_q);
      end
      if (oq_push && !(out_pop && (oq_cnt_q != '0))) begin
        oq_cnt_q <= oq_cnt_q + 1'b1;
      end else if (!oq_push && out_pop && (oq_cnt_q != '0)) begin
        oq_cnt_q <= oq_cnt_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (oq_push) begin
      oq_data_q[oq_wr_q] <= inf_data;
    end
  end

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  logic [IdW-1:0] beat_age;

  assign beat_age = beat_id_i - run_rd_q[IdW-1:0];

  // Every beat belongs to a live burst and arrives at most len + 1 times
  a_beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> ({1'b0, beat_age} < run_count) || run_full);
  a_beat_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> run_cnt_q[beat_id_i] <= (LenW + 1)'(run_len_q[beat_id_i]));
  a_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> beat_last_i == (run_cnt_q[beat_id_i] == (LenW + 1)'(run_len_q[beat_id_i])));
  a_slot_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !beat_taken |-> !slot_vld_q[beat_slot]);
  a_runs_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_count <= (IdW + 1)'(Runs));
  a_slots_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_used <= (SlotW + 1)'(Slots));
  a_out_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ({1'b0, oq_cnt_q} + OutPtrW'(inf_vld_q)) <= (OutPtrW + 1)'(OutDepth));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i |=> $stable(
      out_tag_o
  ) && $stable(
      out_data_o
  ));
  a_stage_one_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(launch_ram && stage_vld_q[launch_bank]));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
