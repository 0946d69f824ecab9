// Debug access while halted

module bmt_debug
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  input  dbg_req_t              host_pipe_dbg,
  output dbg_rsp_t              pipe_host_dbg,

  // State of the pipeline
  input  logic                  run_debug_running,
  input  logic                  issue_debug_busy_ex1,
  input  logic [NUM_SREGS-1:0]  sb_debug_sreg,
  input  logic [NUM_VREGS-1:0]  sb_debug_vreg,
  input  logic [NUM_MREGS-1:0]  sb_debug_mreg,

  // Architectural state
  output logic [SREG_IDX_W-1:0] debug_scalar_idx,
  input  logic [XLEN-1:0]       scalar_debug_rdata,
  input  logic [NUM_LANES-1:0]  lane_debug_exec,
  input  loop_state_t           loop_debug_state,
  input  logic [63:0]           lane_debug_stack_rdata,
  input  logic [PC_W-1:0]       run_debug_pc,
  output dbg_req_t              pipe_vrf_dbg,
  input  logic [63:0]           vrf_pipe_dbg_rdata,

  // Writes
  output sreg_wr_t              debug_scalar_wr,
  output logic                  debug_lane_wr,
  output logic                  debug_lane_stack_wr,
  output logic                  debug_run_pc_wr
);

  typedef enum logic {
    DBG_IDLE = 1'b0,
    DBG_WAIT = 1'b1
  } debug_state_e;

  debug_state_e state_q;
  logic         pending;
  logic         access;
  logic         write;
  logic [63:0]  rdata;
  loop_entry_t  loop_entry;

  // Wait for the register and for EX1 to drain
  always_comb begin
    case (host_pipe_dbg.cls)
      DBG_SCALAR: pending = sb_debug_sreg[host_pipe_dbg.idx];
      DBG_VECTOR: pending = sb_debug_vreg[host_pipe_dbg.idx];
      DBG_MASK:   pending = sb_debug_mreg[host_pipe_dbg.idx[MREG_IDX_W-1:0]];
      default:    pending = 1'b0;
    endcase
  end

  assign access = (state_q == DBG_WAIT) && host_pipe_dbg.valid && !run_debug_running
      && !issue_debug_busy_ex1 && !pending;
  assign write = access && host_pipe_dbg.write;

  // Hold the register index in a flop, so the host port does not reach the read ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debug_scalar_idx <= '0;
    end else if (state_q == DBG_IDLE) begin
      debug_scalar_idx <= host_pipe_dbg.idx;
    end
  end

  // Go back to idle after done, the host drops valid in that cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DBG_IDLE;
    end else begin
      case (state_q)
        DBG_IDLE: begin
          if (host_pipe_dbg.valid && !run_debug_running) begin
            state_q <= DBG_WAIT;
          end
        end
        DBG_WAIT: begin
          if (access || !host_pipe_dbg.valid) begin
            state_q <= DBG_IDLE;
          end
        end
        default: begin
          state_q <= DBG_IDLE;
        end
      endcase
    end
  end

  // Read the selected state
  assign loop_entry = host_pipe_dbg.idx[0] ? loop_debug_state.outer : loop_debug_state.inner;

  always_comb begin
    rdata = '0;
    case (host_pipe_dbg.cls)
      DBG_SCALAR: rdata = {32'd0, scalar_debug_rdata};
      DBG_VECTOR, DBG_MASK: rdata = vrf_pipe_dbg_rdata;
      DBG_EXEC: rdata = {48'd0, lane_debug_exec};
      DBG_LOOP: begin
        if (host_pipe_dbg.idx == 5'd2) begin
          rdata = {62'd0, loop_debug_state.depth};
        end else if (host_pipe_dbg.idx < 5'd2) begin
          rdata = {loop_entry.count, 4'd0, loop_entry.last, 4'd0, loop_entry.start};
        end
      end
      DBG_PC: rdata = {52'd0, run_debug_pc};
      DBG_STACK: rdata = lane_debug_stack_rdata;
      default: rdata = '0;
    endcase
  end

  assign pipe_host_dbg.done = access;
  assign pipe_host_dbg.rdata = rdata;

  // Forward vector and mask accesses in the done cycle only
  always_comb begin
    pipe_vrf_dbg = host_pipe_dbg;
    pipe_vrf_dbg.valid = access && (host_pipe_dbg.cls == DBG_VECTOR || host_pipe_dbg.cls == DBG_MASK);
  end

  assign debug_scalar_wr.valid = write && host_pipe_dbg.cls == DBG_SCALAR && host_pipe_dbg.idx != '0;
  assign debug_scalar_wr.idx = host_pipe_dbg.idx;
  assign debug_scalar_wr.data = host_pipe_dbg.wdata[XLEN-1:0];
  assign debug_lane_wr = write && host_pipe_dbg.cls == DBG_EXEC;
  assign debug_lane_stack_wr = write && host_pipe_dbg.cls == DBG_STACK;
  assign debug_run_pc_wr = write && host_pipe_dbg.cls == DBG_PC;

endmodule
