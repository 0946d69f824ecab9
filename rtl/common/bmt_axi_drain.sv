// Memory master requests kept through a core reset

module bmt_axi_drain
  import bmt_pkg::*;
#(
  parameter int unsigned WLEN_DEPTH = 32,
  parameter int unsigned OUT_W      = 7,
  parameter bit          W_FLOP     = 1'b1,
  // An arbiter register, not these, drives the memory, so a core reset drops what they hold
  parameter bit          DROP_HELD  = 1'b0
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    core_live,

  // Requests of the core side
  input  logic                    core_axi_ar_valid,
  output logic                    axi_core_ar_ready,
  input  logic [MEM_ID_W-1:0]     core_axi_ar_id,
  input  logic [MEM_ADDR_W-1:0]   core_axi_ar_addr,
  input  logic [7:0]              core_axi_ar_len,
  input  logic                    core_axi_aw_valid,
  output logic                    axi_core_aw_ready,
  input  logic [MEM_ID_W-1:0]     core_axi_aw_id,
  input  logic [MEM_ADDR_W-1:0]   core_axi_aw_addr,
  input  logic [7:0]              core_axi_aw_len,
  input  logic                    core_axi_w_valid,
  output logic                    axi_core_w_ready,
  input  logic [MEM_DATA_W-1:0]   core_axi_w_data,
  input  logic [MEM_DATA_W/8-1:0] core_axi_w_strb,

  // Last read beats and write responses taken from the memory
  input  logic                    mem_axi_r_done,
  input  logic                    mem_axi_b_done,

  // Memory master requests and write data
  output logic                    mem_arvalid,
  input  logic                    mem_arready,
  output logic [MEM_ID_W-1:0]     mem_arid,
  output logic [MEM_ADDR_W-1:0]   mem_araddr,
  output logic [7:0]              mem_arlen,
  output logic                    mem_awvalid,
  input  logic                    mem_awready,
  output logic [MEM_ID_W-1:0]     mem_awid,
  output logic [MEM_ADDR_W-1:0]   mem_awaddr,
  output logic [7:0]              mem_awlen,
  output logic                    mem_wvalid,
  input  logic                    mem_wready,
  output logic [MEM_DATA_W-1:0]   mem_wdata,
  output logic [MEM_DATA_W/8-1:0] mem_wstrb,
  output logic                    mem_wlast,

  // Port state
  output logic                    axi_all_live,
  output logic                    axi_all_drain_q,
  output logic                    axi_all_drain,
  output logic                    axi_all_open,
  output logic                    axi_all_ar_load,
  output logic                    axi_all_aw_load,
  output logic                    axi_all_w_load,
  output logic                    axi_all_ar_drop,
  output logic                    axi_all_aw_drop
);

  logic             live_q;
  logic             drain_q;
  logic             drain;
  logic             drained;
  logic [OUT_W-1:0] reads_q;
  logic [OUT_W-1:0] writes_q;

  // Address registers
  logic             arvalid_q;
  logic             awvalid_q;
  logic             ar_load;
  logic             aw_load;
  logic             ar_drop;
  logic             aw_drop;

  // Write data
  logic             wlen_ready;
  logic             wlen_valid;
  logic [7:0]       wlen_head;
  logic             wbeat_last;
  logic [7:0]       wbeat_q;
  logic             w_busy;
  logic             w_load;
  logic             wlen_pop;
  logic             whead_wait;
  logic             whead_dead;

  // Take no transfer in the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Drain what was issued before a core reset, and issue nothing new meanwhile
  assign drained = (reads_q == '0) && (writes_q == '0) && !wlen_valid && !w_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (!core_live || drained) begin
      drain_q <= !core_live;
    end
  end

  assign drain = drain_q || !core_live;
  assign axi_all_live = live_q;
  assign axi_all_drain_q = drain_q;
  assign axi_all_drain = drain;
  assign axi_all_open = live_q && !drain;

  // Count requests from their address register until their answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
      writes_q <= '0;
    end else begin
      reads_q <= reads_q + OUT_W'(ar_load) - OUT_W'(mem_axi_r_done) - OUT_W'(ar_drop);
      writes_q <= writes_q + OUT_W'(aw_load) - OUT_W'(mem_axi_b_done) - OUT_W'(aw_drop);
    end
  end

  // Read address register, held until the memory takes it
  assign axi_core_ar_ready = axi_all_open && (!arvalid_q || mem_arready);
  assign ar_load = core_axi_ar_valid && axi_core_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
      mem_arid <= '0;
      mem_araddr <= '0;
      mem_arlen <= '0;
    end else begin
      if (ar_load || mem_arready || ar_drop) begin
        arvalid_q <= ar_load;
      end
      if (ar_load) begin
        mem_arid <= core_axi_ar_id;
        mem_araddr <= core_axi_ar_addr;
        mem_arlen <= core_axi_ar_len;
      end
    end
  end

  // Write address register; each burst's length waits for its data
  assign axi_core_aw_ready = axi_all_open && (!awvalid_q || mem_awready) && wlen_ready;
  assign aw_load = core_axi_aw_valid && axi_core_aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      mem_awid <= '0;
      mem_awaddr <= '0;
      mem_awlen <= '0;
    end else begin
      if (aw_load || mem_awready || aw_drop) begin
        awvalid_q <= aw_load;
      end
      if (aw_load) begin
        mem_awid <= core_axi_aw_id;
        mem_awaddr <= core_axi_aw_addr;
        mem_awlen <= core_axi_aw_len;
      end
    end
  end

  bmt_fifo #(
    .WIDTH (8),
    .DEPTH (WLEN_DEPTH)
  ) u_wlen_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (aw_load),
    .in_ready  (wlen_ready),
    .in_data   (core_axi_aw_len),
    .out_valid (wlen_valid),
    .out_ready (wlen_pop),
    .out_data  (wlen_head)
  );

  // Drop held requests from the first cycle of a core reset, as nothing downstream has taken them
  if (DROP_HELD) begin : g_drop
    localparam int unsigned WLEN_COUNT_W = $clog2(WLEN_DEPTH + 1);

    logic [WLEN_COUNT_W-1:0] wlen_count_q;
    logic                    wdead_q;
    logic                    whead_only;

    assign ar_drop = !core_live && arvalid_q;
    assign aw_drop = !core_live && awvalid_q;

    // Count the burst lengths queued for write data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wlen_count_q <= '0;
      end else begin
        wlen_count_q <= wlen_count_q + WLEN_COUNT_W'(aw_load) - WLEN_COUNT_W'(wlen_pop);
      end
    end

    // Mark the youngest length dead when its address is dropped
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wdead_q <= 1'b0;
      end else if (aw_drop || whead_dead) begin
        wdead_q <= aw_drop;
      end
    end

    // Keep the data flop from loading a beat of a burst whose address is still held here,
    // so that a drop leaves no beat of it in the flop. The flop may load in the cycle the
    // address is taken, which keeps the first beat on time. A beat passed straight on is
    // offered as before, because the arbiter takes none of a burst it has not granted,
    // and a beat of a dropped burst that waits for wready is given up with its length.
    assign whead_only = wlen_count_q == WLEN_COUNT_W'(1);
    assign whead_wait = W_FLOP && awvalid_q && whead_only && !(mem_awvalid && mem_awready);

    // Remove a dead length with no beat
    assign whead_dead = wdead_q && whead_only;
  end else begin : g_keep
    assign ar_drop = 1'b0;
    assign aw_drop = 1'b0;
    assign whead_wait = 1'b0;
    assign whead_dead = 1'b0;
  end

  // Send the core's beats, or beats with no strobe for every beat owed while draining
  assign wbeat_last = wbeat_q == wlen_head;
  assign wlen_pop = (w_load && wbeat_last) || whead_dead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbeat_q <= '0;
    end else if (w_load) begin
      wbeat_q <= wbeat_last ? '0 : wbeat_q + 1'b1;
    end
  end

  if (W_FLOP) begin : g_w_flop
    logic wvalid_q;
    logic w_free;

    assign w_free = !wvalid_q || mem_wready;
    assign axi_core_w_ready = axi_all_open && wlen_valid && !whead_wait && w_free;
    assign w_load = live_q && wlen_valid && !whead_wait && !whead_dead && w_free
                    && (drain || core_axi_w_valid);
    assign w_busy = wvalid_q;
    assign mem_wvalid = wvalid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wvalid_q <= 1'b0;
        mem_wdata <= '0;
        mem_wstrb <= '0;
        mem_wlast <= 1'b0;
      end else begin
        if (w_load) begin
          mem_wdata <= drain ? '0 : core_axi_w_data;
          mem_wstrb <= drain ? '0 : core_axi_w_strb;
          mem_wlast <= wbeat_last;
        end
        if (w_load || mem_wready) begin
          wvalid_q <= w_load;
        end
      end
    end
  end else begin : g_w_direct
    logic                    held_q;
    logic [  MEM_DATA_W-1:0] held_data_q;
    logic [MEM_DATA_W/8-1:0] held_strb_q;

    // Pass the beat through in the cycle it is offered
    assign mem_wvalid = live_q && wlen_valid && !whead_wait && !whead_dead
                        && (drain || core_axi_w_valid);
    assign axi_core_w_ready = axi_all_open && wlen_valid && !whead_wait && mem_wready;
    assign w_load = mem_wvalid && mem_wready;
    assign w_busy = 1'b0;
    assign mem_wdata = held_q ? held_data_q : (drain ? '0 : core_axi_w_data);
    assign mem_wstrb = held_q ? held_strb_q : (drain ? '0 : core_axi_w_strb);
    assign mem_wlast = wbeat_last;

    // Keep a beat that waits for wready, because a core reset clears its source
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= 1'b0;
      end else begin
        held_q <= mem_wvalid && !mem_wready;
      end
    end

    always_ff @(posedge clk) begin
      if (mem_wvalid && !mem_wready && !held_q) begin
        held_data_q <= mem_wdata;
        held_strb_q <= mem_wstrb;
      end
    end
  end

  // Drive the addresses from flops, and offer none in a core reset when they are dropped
  assign mem_arvalid = arvalid_q && (core_live || !DROP_HELD);
  assign mem_awvalid = awvalid_q && (core_live || !DROP_HELD);
  assign axi_all_ar_load = ar_load;
  assign axi_all_aw_load = aw_load;
  assign axi_all_w_load = w_load;
  assign axi_all_ar_drop = ar_drop;
  assign axi_all_aw_drop = aw_drop;

endmodule
