// pkam_enc: Hsiao (72,64) SEC-DED encoder, combinational. Each check bit is a balanced XOR
// tree over the 26 data bits of its row of the H matrix; the data passes through unchanged.
module pkam_enc
  import pkam_pkg::*;
(
    pkam_enc_if.enc enc_port
);

  check_t check;

  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      check[row] = ^(enc_port.data & ECC_ROW_MASK[row]);
    end
  end

  assign enc_port.code = '{check: check, data: enc_port.data};

endmodule
