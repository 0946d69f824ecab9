// Memory master side of the job DMA through a core reset

module bmt_job_guard
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    core_rst_n,

  // Requests of the units
  input  logic                    unit_guard_arvalid,
  output logic                    guard_unit_arready,
  input  logic [MEM_ID_W-1:0]     unit_guard_arid,
  input  logic [MEM_ADDR_W-1:0]   unit_guard_araddr,
  input  logic [7:0]              unit_guard_arlen,
  input  logic                    unit_guard_awvalid,
  output logic                    guard_unit_awready,
  input  logic [MEM_ID_W-1:0]     unit_guard_awid,
  input  logic [MEM_ADDR_W-1:0]   unit_guard_awaddr,
  input  logic [7:0]              unit_guard_awlen,
  input  logic [MEM_DATA_W-1:0]   unit_guard_wdata,
  input  logic [MEM_DATA_W/8-1:0] unit_guard_wstrb,
  input  logic                    unit_guard_wlast,
  input  logic                    unit_guard_wvalid,
  output logic                    guard_unit_wready,
  output logic                    guard_unit_rvalid,
  output logic                    guard_unit_bvalid,

  // Memory master
  output logic                    job_mem_arvalid,
  input  logic                    mem_job_arready,
  output logic [MEM_ID_W-1:0]     job_mem_arid,
  output logic [MEM_ADDR_W-1:0]   job_mem_araddr,
  output logic [7:0]              job_mem_arlen,
  input  logic                    mem_job_rvalid,
  output logic                    job_mem_rready,
  input  logic                    mem_job_rlast,
  output logic                    job_mem_awvalid,
  input  logic                    mem_job_awready,
  output logic [MEM_ID_W-1:0]     job_mem_awid,
  output logic [MEM_ADDR_W-1:0]   job_mem_awaddr,
  output logic [7:0]              job_mem_awlen,
  output logic [MEM_DATA_W-1:0]   job_mem_wdata,
  output logic [MEM_DATA_W/8-1:0] job_mem_wstrb,
  output logic                    job_mem_wlast,
  output logic                    job_mem_wvalid,
  input  logic                    mem_job_wready,
  input  logic                    mem_job_bvalid,
  output logic                    job_mem_bready,

  output logic                    guard_all_drain
);

  localparam int unsigned OUT_W = 7;
  localparam int unsigned WLEN_DEPTH = 32;

  logic                  drain_q;
  logic                  drain;
  logic [OUT_W-1:0]      reads_q;
  logic [OUT_W-1:0]      writes_q;

  // Address registers
  logic                  ar_load;
  logic                  ar_take;
  logic                  ar_valid_q;
  logic                  aw_load;
  logic                  aw_take;
  logic                  aw_valid_q;

  // Write data
  logic                  wlen_ready;
  logic                  wlen_valid;
  logic [7:0]            wlen_head;
  logic                  wlen_pop;
  logic [7:0]            w_count_q;
  logic                  w_last;
  logic                  w_take;
  logic                  guard_unused;

  // Hold new requests from the core reset until every earlier one is answered
  assign drain = drain_q || !core_rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (!core_rst_n) begin
      drain_q <= 1'b1;
    end else if ((reads_q == '0) && (writes_q == '0) && !wlen_valid && !ar_valid_q && !aw_valid_q) begin
      drain_q <= 1'b0;
    end
  end

  assign guard_all_drain = drain;

  // Read address register, held through the core reset
  assign ar_load = !ar_valid_q || mem_job_arready;
  assign ar_take = ar_load && unit_guard_arvalid && !drain;
  assign guard_unit_arready = ar_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      job_mem_arid <= '0;
      job_mem_araddr <= '0;
      job_mem_arlen <= '0;
    end else if (ar_load) begin
      ar_valid_q <= ar_take;
      if (ar_take) begin
        job_mem_arid <= unit_guard_arid;
        job_mem_araddr <= unit_guard_araddr;
        job_mem_arlen <= unit_guard_arlen;
      end
    end
  end

  assign job_mem_arvalid = ar_valid_q && rst_n;

  // Write address register; the burst length is kept until its data is sent
  assign aw_load = !aw_valid_q || mem_job_awready;
  assign aw_take = aw_load && unit_guard_awvalid && !drain && wlen_ready;
  assign guard_unit_awready = aw_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      job_mem_awid <= '0;
      job_mem_awaddr <= '0;
      job_mem_awlen <= '0;
    end else if (aw_load) begin
      aw_valid_q <= aw_take;
      if (aw_take) begin
        job_mem_awid <= unit_guard_awid;
        job_mem_awaddr <= unit_guard_awaddr;
        job_mem_awlen <= unit_guard_awlen;
      end
    end
  end

  assign job_mem_awvalid = aw_valid_q && rst_n;

  bmt_fifo #(
    .WIDTH (8),
    .DEPTH (WLEN_DEPTH)
  ) u_wlen_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (aw_take),
    .in_ready  (wlen_ready),
    .in_data   (unit_guard_awlen),
    .out_valid (wlen_valid),
    .out_ready (wlen_pop),
    .out_data  (wlen_head)
  );

  // Send write data. A burst open at a core reset is finished with zero strobes,
  // because the units have lost its data.
  assign w_last = w_count_q == wlen_head;

  always_comb begin
    job_mem_wdata = unit_guard_wdata;
    job_mem_wstrb = unit_guard_wstrb;
    job_mem_wvalid = rst_n && wlen_valid && unit_guard_wvalid;
    if (drain) begin
      job_mem_wdata = '0;
      job_mem_wstrb = '0;
      job_mem_wvalid = rst_n && wlen_valid;
    end
  end

  assign job_mem_wlast = w_last;
  assign guard_unit_wready = wlen_valid && !drain && mem_job_wready;
  assign w_take = wlen_valid && (drain || unit_guard_wvalid) && mem_job_wready;
  assign wlen_pop = w_take && w_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count_q <= '0;
    end else if (w_take) begin
      w_count_q <= w_last ? '0 : w_count_q + 1'b1;
    end
  end

  // Take every response, and drop those that answer requests from before a core reset.
  // The arbiter keeps the memory's ready low in reset.
  assign job_mem_rready = 1'b1;
  assign job_mem_bready = 1'b1;
  assign guard_unit_rvalid = mem_job_rvalid && !drain;
  assign guard_unit_bvalid = mem_job_bvalid && !drain;

  // Count bursts issued and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
      writes_q <= '0;
    end else begin
      reads_q <= reads_q + OUT_W'(ar_valid_q && mem_job_arready)
                 - OUT_W'(mem_job_rvalid && mem_job_rlast);
      writes_q <= writes_q + OUT_W'(aw_valid_q && mem_job_awready) - OUT_W'(mem_job_bvalid);
    end
  end

  assign guard_unused = unit_guard_wlast;

endmodule
