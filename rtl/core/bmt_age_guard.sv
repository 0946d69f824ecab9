// Issue hold on the age distance

module bmt_age_guard
  import bmt_pkg::*;
#(
  parameter int unsigned NUM_AGES = 13,
  parameter int unsigned AGE_LIMIT = 64
) (
  input  logic                           clk,
  input  logic                           rst_n,

  // Sequence number the next issued bundle takes
  input  logic [SEQ_W-1:0]               pipe_guard_seq,

  // Ages still compared by the ordering logic
  input  logic [NUM_AGES-1:0]            core_guard_age_valid,
  input  logic [NUM_AGES-1:0][SEQ_W-1:0] core_guard_age_seq,

  output logic                           guard_pipe_hold
);

  logic [NUM_AGES-1:0] age_far;
  logic                hold_q;

  // Flag every live age that is far behind issue. Sequence numbers compare
  // modulo 2**SEQ_W, so two live ages must never be half that range apart;
  // holding issue at AGE_LIMIT keeps them far below it, with room for the
  // one cycle that the registered hold lags.
  for (genvar a = 0; a < NUM_AGES; a++) begin : g_age
    logic [SEQ_W-1:0] distance;

    assign distance = pipe_guard_seq - core_guard_age_seq[a];
    assign age_far[a] = core_guard_age_valid[a] && (distance >= SEQ_W'(AGE_LIMIT));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= |age_far;
    end
  end

  assign guard_pipe_hold = hold_q;

endmodule
