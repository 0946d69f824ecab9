// CRC-32 step over one beat

module bmt_pkt_crc32
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
  import bmt_pkt_crc32_table::*;
(
  input  logic [             31:0] crc_in,
  input  logic [STREAM_DATA_W-1:0] data,
  input  logic [    PKT_CNT_W-1:0] count,
  output logic [             31:0] crc_out
);

  localparam int unsigned PAD_W = PKT_CNT_W - 1;

  logic [        PAD_W-1:0] pad_bytes;
  logic [STREAM_DATA_W-1:0] kept;
  logic [STREAM_DATA_W-1:0] aligned;
  logic [STREAM_DATA_W-1:0] placed;
  logic [STREAM_DATA_W-1:0] beat;
  logic [             31:0] folded;
  logic [             31:0] tail;

  // Right-align the valid bytes so that the leading zero bytes leave a zero
  // register unchanged. The register then enters as the first four message
  // bytes, and the part of it that a short beat does not consume is shifted.
  assign pad_bytes = PAD_W'(PKT_BEAT_BYTES - count);

  always_comb begin
    for (int unsigned b = 0; b < PKT_BEAT_BYTES; b++) begin
      kept[8*b+:8] = (PKT_CNT_W'(b) < count) ? data[8*b+:8] : 8'h00;
    end
  end

  assign aligned = kept << {pad_bytes, 3'b000};
  assign placed = {{(STREAM_DATA_W - 32) {1'b0}}, crc_in} << {pad_bytes, 3'b000};
  assign beat = aligned ^ placed;

  // Apply the beat matrix
  always_comb begin
    for (int unsigned o = 0; o < 32; o++) begin
      folded[o] = ^(beat & CRC32_BEAT_ROWS[o]);
    end
  end

  // Keep the unconsumed register bytes of a beat shorter than four bytes
  always_comb begin
    tail = '0;
    if (count < PKT_CNT_W'(PKT_FCS_BYTES)) begin
      tail = crc_in >> {count[1:0], 3'b000};
    end
  end

  assign crc_out = (count == '0) ? crc_in : (folded ^ tail);

endmodule
