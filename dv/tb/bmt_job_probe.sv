// Job frame probe

module bmt_job_probe (
  input logic        clk,
  input logic        core_rst_n,
  input logic        rx_tvalid,
  input logic        rx_tready,
  input logic        rx_tlast,
  input logic [63:0] rx_tuser
);

  import "DPI-C" function void bmt_tb_job_beat(
    input bit first,
    input bit last,
    input longint unsigned user
  );

  logic open_frame;

  // Report every beat the job DMA hands to its packet port
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      open_frame <= 1'b0;
    end else if (rx_tvalid && rx_tready) begin
      bmt_tb_job_beat(!open_frame, rx_tlast, rx_tuser);
      open_frame <= !rx_tlast;
    end
  end

endmodule
