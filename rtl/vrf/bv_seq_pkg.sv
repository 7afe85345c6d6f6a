// Types shared by the sequencers of the pipelined units
package bv_seq_pkg;

  import bv_pkg::*;

  // Field widths of the step records, matching the micro-op and register-file structs
  localparam int unsigned SeqEgW = 7;
  localparam int unsigned SeqElemW = 10;
  localparam int unsigned SeqStepW = 6;

  // One step of a sequencer: the work of one EG issue into the lanes
  typedef struct packed {
    logic [UopTagW-1:0]  tag;
    bv_lane_ctl_t        ctl;         // lane control, valid unused here
    logic [SeqStepW-1:0] step;
    logic [SeqEgW-1:0]   dst_eg;
    logic                wr;          // the step writes its destination EG
    logic                last;        // final step of the instruction
    logic                term;        // no lane work: completion only
    logic                intr;        // completion after an abort stop
    logic [SeqElemW-1:0] vstart;      // vstart of an interrupted completion
    logic [2:0]          need;        // operand slots read by this step
    logic [1:0]          shift_vs1;   // operand EEW is the working width >> shift
    logic [1:0]          shift_vs2;
    logic                narrow;      // result is half width, assembled over two steps
    logic                dst_mask;    // result is mask bits, merged into the old vd EG
    logic                mask_first;  // step loads the old vd EG into the mask accumulator
    logic                iter;        // runs on the iterative datapath
    logic                boundary;    // an abort may stop the instruction before this step
    logic [SeqElemW-1:0] elem0;       // first element of the step at the working width
    logic [SeqElemW-1:0] vl;
    logic [SeqElemW-1:0] first_elem;  // vstart of the instruction
    logic                vm;
    logic                v0_operand;  // v0 is an operand (carry, merge select), not a mask
  } bv_step_t;

  // Step on its way through a fixed-latency pipeline
  typedef struct packed {
    logic     valid;
    bv_step_t step;
  } bv_track_t;

  // Operation class of a uop, decided by the unit that owns it
  typedef struct packed {
    logic iter;
    logic v0_operand;
  } bv_op_class_t;

endpackage
