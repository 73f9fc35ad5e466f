module sbr_crc16
  import sbr_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_init,
    input  logic             i_bit_valid,
    input  logic             i_bit,
    output logic [CRC_W-1:0] o_crc
);

  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] crc_nxt;
  logic             feedback;

  // i_init takes priority over a bit in the same cycle, so the bit is lost
  always_comb begin
    feedback = crc_r[CRC_W-1] ^ i_bit;
    crc_nxt  = crc_r;
    if (i_init) begin
      crc_nxt = CRC_INIT;
    end else if (i_bit_valid) begin
      crc_nxt = {crc_r[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= CRC_INIT;
    end else begin
      crc_r <= crc_nxt;
    end
  end

  assign o_crc = crc_r;

endmodule
