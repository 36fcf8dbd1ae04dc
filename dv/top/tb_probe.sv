// Internal conditions that top-level tests aim at and that no port shows.
module tb_top_probe (
    input logic crc_held
);

  // A result that ended its CRC pass and cannot leave it
  wire crc_held_seen  /* verilator public_flat_rd */;

  assign crc_held_seen = crc_held;

endmodule

bind bgn_top tb_top_probe u_tb_top_probe (
    .crc_held(u_dma.crc_at_push && !u_dma.crc_bypass && !u_dma.crc_push)
);
