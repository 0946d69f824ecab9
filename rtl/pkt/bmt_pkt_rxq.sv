// Receive queue

module bmt_pkt_rxq
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame records from ingress
  input  rx_alloc_t                    ing_rxq_alloc,
  input  rx_finish_t                   ing_rxq_finish,
  output logic                         rxq_ing_full,
  output logic                         rxq_ing_held,
  output logic       [DMEM_ADDR_W-1:0] rxq_ing_oldest,

  // Queue instructions
  input  logic                                     port_rxq_valid,
  input  pktq_op_e                                 port_rxq_op,
  input  logic                                     port_rxq_high,
  input  logic     [NUM_LANES-1:0]                 port_rxq_lane_en,
  input  logic     [  NUM_LANES:0][PKT_RANK_W-1:0] port_rxq_lane_rank,
  input  logic     [NUM_LANES-1:0][    LANE_W-1:0] port_rxq_word,
  output logic     [NUM_LANES-1:0][    LANE_W-1:0] rxq_port_data,

  // Frame lookups of egress and release
  input  logic       [PKT_FID_W-1:0] egr_rxq_fid,
  output rx_lookup_t                 rxq_egr_lookup,
  input  logic       [PKT_FID_W-1:0] rel_rxq_fid,
  output logic                       rxq_rel_present,
  output logic                       rxq_rel_done,
  input  logic                       rel_rxq_release
);

  // Frame records
  logic        [PKT_RXQ_DEPTH-1:0][  DMEM_ADDR_W-1:0] start_q;
  logic        [PKT_RXQ_DEPTH-1:0][    PKT_LEN_W-1:0] length_q;
  pkt_status_t [PKT_RXQ_DEPTH-1:0]                    status_q;
  logic        [PKT_RXQ_DEPTH-1:0]                    done_q;
  logic        [PKT_RXQ_DEPTH-1:0][STREAM_USER_W-1:0] meta_q;
  rx_frame_t   [PKT_RXQ_DEPTH-1:0]                    frame;

  // Frame numbers: released below release_q, handed out below pop_q, arrived below alloc_q
  logic        [    PKT_FID_W-1:0]                    alloc_q;
  logic        [    PKT_FID_W-1:0]                    pop_q;
  logic        [    PKT_FID_W-1:0]                    release_q;
  logic        [  DMEM_ADDR_W-1:0]                    oldest_q;

  logic        [    PKT_FID_W-1:0]                    alloc_next;
  logic        [    PKT_FID_W-1:0]                    pop_next;
  logic        [    PKT_FID_W-1:0]                    pop_moved;
  logic        [    PKT_FID_W-1:0]                    release_next;
  logic                                               release_take;
  logic        [    PKT_FID_W-1:0]                    held_count;
  logic        [    PKT_FID_W-1:0]                    visible;

  // Queue instruction decode
  logic                                               pop_cmd;
  logic        [      NUM_LANES:0][   PKT_RANK_W-1:0] lane_rank;
  logic        [   PKT_RANK_W-1:0]                    pop_count;

  assign held_count = alloc_q - release_q;
  assign visible = alloc_q - pop_q;
  assign rxq_ing_full = held_count == PKT_FID_W'(PKT_RXQ_DEPTH);
  assign rxq_ing_held = held_count != '0;
  assign rxq_ing_oldest = oldest_q;

  // Present frames: arrived and not released
  function automatic logic present(input logic [PKT_FID_W-1:0] fid, input logic [PKT_FID_W-1:0] rel,
                                   input logic [PKT_FID_W-1:0] held);
    logic [PKT_FID_W-1:0] distance;
    distance = fid - rel;
    return distance < held;
  endfunction

  // Record frames
  always_ff @(posedge clk) begin
    if (ing_rxq_alloc.valid) begin
      start_q[ing_rxq_alloc.fid[PKT_RXQ_IDX_W-1:0]] <= ing_rxq_alloc.start;
      meta_q[ing_rxq_alloc.fid[PKT_RXQ_IDX_W-1:0]]  <= ing_rxq_alloc.meta;
    end
    if (ing_rxq_finish.valid) begin
      length_q[ing_rxq_finish.fid[PKT_RXQ_IDX_W-1:0]] <= ing_rxq_finish.length;
      status_q[ing_rxq_finish.fid[PKT_RXQ_IDX_W-1:0]] <= ing_rxq_finish.status;
    end
  end

  // Done flags are control state, so they are reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      for (int unsigned e = 0; e < PKT_RXQ_DEPTH; e++) begin
        if (ing_rxq_finish.valid && (ing_rxq_finish.fid[PKT_RXQ_IDX_W-1:0] == PKT_RXQ_IDX_W'(e))) begin
          done_q[e] <= 1'b1;
        end else if (ing_rxq_alloc.valid && (ing_rxq_alloc.fid[PKT_RXQ_IDX_W-1:0] == PKT_RXQ_IDX_W'(e))) begin
          done_q[e] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < PKT_RXQ_DEPTH; e++) begin
      frame[e].start  = start_q[e];
      frame[e].done   = done_q[e];
      frame[e].length = length_q[e];
      frame[e].status = status_q[e];
    end
  end

  // Rank of each active lane among the active lanes below it
  assign lane_rank = port_rxq_lane_rank;
  assign pop_count = lane_rank[NUM_LANES];

  assign pop_cmd   = port_rxq_valid && (port_rxq_op == PKTQ_RXPOP);

  // Answer the queue instructions
  always_comb begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      logic [PKT_FID_W-1:0] fid;
      logic [PKT_RXQ_IDX_W-1:0] idx;

      rxq_port_data[i] = '0;
      fid = '0;
      unique case (port_rxq_op)
        PKTQ_RXPOP: begin
          fid = pop_q + PKT_FID_W'(lane_rank[i]);
          idx = fid[PKT_RXQ_IDX_W-1:0];
          if (port_rxq_lane_en[i] && (PKT_FID_W'(lane_rank[i]) < visible)) begin
            rxq_port_data[i][PKT_W_VALID] = 1'b1;
            rxq_port_data[i][PKT_W_FID_LSB+:PKT_FID_W] = fid;
            rxq_port_data[i][PKT_W_ADDR_LSB+:DMEM_ADDR_W] = frame[idx].start;
          end
        end
        PKTQ_RXSTAT: begin
          fid = port_rxq_word[i][PKT_W_FID_LSB+:PKT_FID_W];
          idx = fid[PKT_RXQ_IDX_W-1:0];
          if (port_rxq_lane_en[i] && present(fid, release_q, held_count)) begin
            rxq_port_data[i][PKT_W_DONE] = frame[idx].done;
            rxq_port_data[i][PKT_W_FID_LSB+:PKT_FID_W] = fid;
            if (frame[idx].done) begin
              rxq_port_data[i][PKT_W_TRUNC] = frame[idx].status.truncated;
              rxq_port_data[i][PKT_W_UPSTREAM] = frame[idx].status.upstream;
              rxq_port_data[i][PKT_W_FCS_BAD] = frame[idx].status.fcs_bad;
              rxq_port_data[i][PKT_LEN_W-1:0] = frame[idx].length;
            end
          end
        end
        PKTQ_RXMETA: begin
          fid = port_rxq_word[i][PKT_W_FID_LSB+:PKT_FID_W];
          idx = fid[PKT_RXQ_IDX_W-1:0];
          if (port_rxq_lane_en[i] && present(fid, release_q, held_count)) begin
            rxq_port_data[i] = port_rxq_high ? meta_q[idx][63:32] : meta_q[idx][31:0];
          end
        end
        default: begin
          idx = '0;
        end
      endcase
    end
  end

  // Hand out at most the visible frames
  assign pop_moved = (PKT_FID_W'(pop_count) < visible) ? PKT_FID_W'(pop_count) : visible;
  assign alloc_next = alloc_q + PKT_FID_W'(ing_rxq_alloc.valid);

  // Release through a present frame; handing out follows a release that passes it
  assign release_take = rel_rxq_release && present(rel_rxq_fid, release_q, held_count);
  assign release_next = release_take ? rel_rxq_fid + 1'b1 : release_q;

  always_comb begin
    pop_next = pop_q + (pop_cmd ? pop_moved : '0);
    if ((pop_next - release_q) < (release_next - release_q)) begin
      pop_next = release_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q   <= '0;
      pop_q     <= '0;
      release_q <= '0;
    end else begin
      alloc_q   <= alloc_next;
      pop_q     <= pop_next;
      release_q <= release_next;
    end
  end

  // Start of the oldest held frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= '0;
    end else if (ing_rxq_alloc.valid && (release_next == alloc_q)) begin
      oldest_q <= ing_rxq_alloc.start;
    end else if (release_take) begin
      oldest_q <= frame[release_next[PKT_RXQ_IDX_W-1:0]].start;
    end
  end

  // Frame lookups
  assign rxq_egr_lookup.present = present(egr_rxq_fid, release_q, held_count);
  assign rxq_egr_lookup.frame = frame[egr_rxq_fid[PKT_RXQ_IDX_W-1:0]];
  assign rxq_egr_lookup.meta = meta_q[egr_rxq_fid[PKT_RXQ_IDX_W-1:0]];
  assign rxq_rel_present = present(rel_rxq_fid, release_q, held_count);
  assign rxq_rel_done = done_q[rel_rxq_fid[PKT_RXQ_IDX_W-1:0]];

endmodule
