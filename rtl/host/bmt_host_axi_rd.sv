// Host read channels

module bmt_host_axi_rd
  import bmt_pkg::*;
  import bmt_host_pkg::*;
#(
  parameter bit LOOKASIDE = 1'b0
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   host_ready_enable,

  // AXI read address and data
  input  logic [HOST_ID_W-1:0]   host_arid,
  input  logic [HOST_ADDR_W-1:0] host_araddr,
  input  logic [7:0]             host_arlen,
  input  logic [1:0]             host_arburst,
  input  logic                   host_arvalid,
  output logic                   host_arready,
  output logic [HOST_ID_W-1:0]   host_rid,
  output logic [HOST_DATA_W-1:0] host_rdata,
  output logic [1:0]             host_rresp,
  output logic                   host_rlast,
  output logic                   host_rvalid,
  input  logic                   host_rready,

  // State seen by the beats
  input  logic                   runctl_all_running,
  input  logic                   runctl_all_core_rst_active,
  input  logic                   runctl_all_dbg_idle,
  input  logic                   awr_all_dbg_pending,

  // Register reads
  output host_reg_e              ard_regs_rd_index,
  input  logic [HOST_DATA_W-1:0] regs_ard_rd_data,

  // Aperture reads
  input  logic                   rbuf_ard_valid,
  output logic                   ard_rbuf_ready,
  input  logic [HOST_DATA_W-1:0] rbuf_ard_data,
  input  logic                   rbuf_ard_error,

  // Debug reads
  output logic                   ard_runctl_dbg_start,
  input  logic                   runctl_ard_dbg_done,
  input  logic [HOST_DATA_W-1:0] runctl_ard_dbg_rdata,
  input  logic                   runctl_ard_dbg_error
);

  logic                   burst_valid;
  logic [HOST_ID_W-1:0]   burst_id;
  logic [1:0]             burst_type;
  logic [HOST_ADDR_W-1:3] beat_word;
  logic                   dbg_wait_q;
  logic                   dbg_have_q;
  logic                   rvalid_q;
  logic [HOST_ID_W-1:0]   rid_q;
  logic [HOST_DATA_W-1:0] rdata_q;
  logic [1:0]             rresp_q;
  logic                   rlast_q;

  host_beat_e             beat_class;
  logic                   last_beat;
  logic                   beat_go;
  logic                   beat_error;
  logic [HOST_DATA_W-1:0] beat_data;
  logic                   r_free;
  logic                   r_load;

  // Queue read bursts
  bmt_host_burst u_ar (
    .clk               (clk),
    .rst_n             (rst_n),
    .host_ready_enable (host_ready_enable),
    .ax_id             (host_arid),
    .ax_addr           (host_araddr),
    .ax_len            (host_arlen),
    .ax_burst          (host_arburst),
    .ax_valid          (host_arvalid),
    .ax_ready          (host_arready),
    .beat_done         (r_load),
    .burst_valid       (burst_valid),
    .burst_id          (burst_id),
    .burst_type        (burst_type),
    .beat_word         (beat_word),
    .last_beat         (last_beat)
  );

  // Classify the current beat and pick its data
  assign beat_class = host_beat_class(beat_word, burst_type, 1'b0, LOOKASIDE);
  assign ard_regs_rd_index = host_reg_e'(beat_word[7:3]);

  always_comb begin
    beat_go = 1'b0;
    beat_error = 1'b0;
    beat_data = '0;
    case (beat_class)
      BEAT_REG: begin
        beat_go   = 1'b1;
        beat_data = regs_ard_rd_data;
      end
      BEAT_APERTURE: begin
        beat_go = rbuf_ard_valid;
        beat_error = rbuf_ard_error;
        beat_data = rbuf_ard_data;
      end
      BEAT_DEBUG: begin
        beat_go = dbg_have_q || (runctl_all_running && !dbg_wait_q);
        beat_error = !dbg_have_q || runctl_ard_dbg_error;
        beat_data = runctl_ard_dbg_rdata;
      end
      default: begin
        beat_go = 1'b1;
        beat_error = 1'b1;
      end
    endcase
  end

  assign r_free = !host_rvalid || host_rready;
  assign r_load = burst_valid && beat_go && r_free;
  assign ard_rbuf_ready = burst_valid && (beat_class == BEAT_APERTURE) && r_free;

  // Debug reads give way to a waiting debug write
  assign ard_runctl_dbg_start = burst_valid && (beat_class == BEAT_DEBUG) && !runctl_all_running
                                && !dbg_wait_q && !dbg_have_q && runctl_all_dbg_idle
                                && !awr_all_dbg_pending && !runctl_all_core_rst_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_wait_q <= 1'b0;
      dbg_have_q <= 1'b0;
    end else begin
      if (ard_runctl_dbg_start) begin
        dbg_wait_q <= 1'b1;
      end else if (runctl_ard_dbg_done) begin
        dbg_wait_q <= 1'b0;
      end
      if (runctl_ard_dbg_done) begin
        dbg_have_q <= 1'b1;
      end else if (r_load) begin
        dbg_have_q <= 1'b0;
      end
    end
  end

  // Read data register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rid_q <= '0;
      rresp_q <= '0;
      rlast_q <= 1'b0;
    end else if (r_free) begin
      rvalid_q <= r_load;
      if (r_load) begin
        rid_q   <= burst_id;
        rresp_q <= beat_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        rlast_q <= last_beat;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_load) begin
      rdata_q <= beat_error ? '0 : beat_data;
    end
  end

  assign host_rvalid = rvalid_q && host_ready_enable;
  assign host_rid = rid_q;
  assign host_rdata = rdata_q;
  assign host_rresp = rresp_q;
  assign host_rlast = rlast_q;

endmodule
