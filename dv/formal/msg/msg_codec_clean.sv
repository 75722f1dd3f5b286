// Codec stand-in of the handoff proof

// With the injection tied off, every word the proof reads was written through the encoder, and
// the msg_codec proof shows that such a word decodes clean and unchanged. The handoff proof
// therefore takes this stand-in, which stores no check bits and reports every word clean, to
// keep the exclusive-OR trees out of its solver.

module stg_msg_codec
  import stg_pkg::*;
(
    input  logic [         31:0] enc_data_i,
    output logic [EccCheckW-1:0] enc_check_o,
    input  logic [         31:0] dec_data_i,
    input  logic [EccCheckW-1:0] dec_check_i,
    output logic [         31:0] dec_data_o,
    output logic                 dec_corrected_o,
    output logic                 dec_uncorrectable_o
);

  assign enc_check_o         = '0;
  assign dec_data_o          = dec_data_i;
  assign dec_corrected_o     = 1'b0;
  assign dec_uncorrectable_o = 1'b0;

endmodule
