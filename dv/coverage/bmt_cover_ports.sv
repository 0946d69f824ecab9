// Host and memory port cover probe

module bmt_cover_ports (
    input logic       clk,
    input logic       rst_n,
    input logic       core_rst_n,
    input logic       host_awvalid,
    input logic       host_wvalid,
    input logic       host_arvalid,
    input logic       host_bvalid,
    input logic       host_bready,
    input logic [1:0] host_bresp,
    input logic       host_rvalid,
    input logic       host_rready,
    input logic [1:0] host_rresp,
    input logic       mem_awvalid,
    input logic       mem_wvalid,
    input logic       mem_arvalid,
    input logic       mem_bvalid,
    input logic       mem_bready,
    input logic [1:0] mem_bresp,
    input logic       mem_rvalid,
    input logic       mem_rready,
    input logic [1:0] mem_rresp,
    input logic       stream_busy
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic host_b_take;
  logic host_r_take;
  logic mem_b_take;
  logic mem_r_take;
  logic mem_busy;
  logic host_busy;
  logic host_access;

  assign host_b_take = host_bvalid && host_bready;
  assign host_r_take = host_rvalid && host_rready;
  assign mem_b_take = mem_bvalid && mem_bready;
  assign mem_r_take = mem_rvalid && mem_rready;
  assign mem_busy = mem_awvalid || mem_wvalid || mem_arvalid || mem_bvalid || mem_rvalid || stream_busy;
  assign host_busy = host_awvalid || host_wvalid || host_arvalid || host_bvalid || host_rvalid;
  assign host_access = host_awvalid || host_arvalid;

  // Error responses given on the host port and taken on the memory port
  cp_host_b_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) host_b_take && (host_bresp == RESP_SLVERR));
  cp_host_r_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) host_r_take && (host_rresp == RESP_SLVERR));
  cp_mem_b_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) mem_b_take && (mem_bresp == RESP_SLVERR));
  cp_mem_b_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) mem_b_take && (mem_bresp == RESP_DECERR));
  cp_mem_r_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) mem_r_take && (mem_rresp == RESP_SLVERR));
  cp_mem_r_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) mem_r_take && (mem_rresp == RESP_DECERR));

  // Resets that hit traffic, each with a host access in its first cycle
  bmt_cover_reset u_block_reset (
      .clk    (clk),
      .reset_n(rst_n),
      .busy   (mem_busy || host_busy),
      .access (host_access)
  );

  bmt_cover_reset u_core_reset (
      .clk    (clk),
      .reset_n(core_rst_n),
      .busy   (mem_busy),
      .access (host_access)
  );

endmodule
