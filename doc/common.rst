Shared primitives
=================

rtl/common holds the building blocks that every unit uses: RAM wrappers, the clock gate, the reset synchronizer, a FIFO, GF(64) arithmetic, the mod-Z rotators, the 256-bit CRC-32C and the column accumulator. They are listed in rtl/common/common.f, and their bound checkers in rtl/common/common_chk.f.

Memories
--------

=============  =====================  ==========================================================================
module         parameters             behaviour
=============  =====================  ==========================================================================
bgn_ram_1p     WIDTH, DEPTH, ADDR_W   one access a cycle (ram_ce, ram_we), read data on ram_rdata the cycle after a read, no write mask
bgn_ram_1r1w   WIDTH, DEPTH, ADDR_W   one read and one write a cycle, read data the cycle after ram_rd_en, a read beside a write of the same word returns the old word
=============  =====================  ==========================================================================

Read data must be used only in the cycle after its read. The simulation model holds it until the next read, but the one-port macros change it on every access. Contents are never reset. The checkers assert that an enabled access has a known address below DEPTH.

Arrays over 4,096 bits map to ASAP7 macros in synthesis, see the unit synthesis note (section Memories and clock gates).

Clocking and reset
------------------

* bgn_clk_gate (clk, cg_en, cg_test_en, cg_gclk) latches cg_en OR cg_test_en while clk is low and gates clk with it. Synthesis uses the ICGx1 cell instead of the latch.
* bgn_rst_sync (STAGES = 2) asserts rst_n_out at once with rst_n_in and releases it on the STAGES-th rising edge after rst_n_in rises.

FIFO
----

bgn_fifo (WIDTH, DEPTH, ADDR_W) is a first-word-fall-through FIFO whose output data and valid come straight from flip-flops. DEPTH must be 2 ** ADDR_W and at least 2. It holds DEPTH words, fifo_count (ADDR_W + 1 bits) is the number held, fifo_in_ready is high exactly when fifo_count < DEPTH, and fifo_out_valid is high exactly when fifo_count > 0. A word pushed in cycle t can be popped from cycle t + 1. No path runs from fifo_out_ready to fifo_in_ready. The checker asserts the count step, no push when full, no pop when empty, and stable data while valid waits for ready on both sides.

Field arithmetic
----------------

==============  ==========  ===============================================================
module          parameters  function
==============  ==========  ===============================================================
bgn_gf_mul      none        gf_p = gf_a * gf_b over x^6 + x + 1, an AND and XOR network
bgn_gf_inv      none        gf_inv = gf_a^-1, with 0 mapped to 0, from a table built at elaboration
bgn_gf_mul_col  LANES=192   every 6-bit lane of gf_col_in times gf_coef
==============  ==========  ===============================================================

Rotation and CRC
----------------

* bgn_rot_col (LANES = 192): lane r of rot_out is lane (r + rot_shift) mod rot_z of rot_in for r < rot_z and zero above. rot_z may be any value from 32 to 192 and rot_shift must be below rot_z. Lanes of rot_in at rot_z and above are ignored. It is built from a right shift by rot_shift, a left shift by rot_z - rot_shift and a per-lane select.
* bgn_rot_win16: lane l of win_out is symbol (win_base + l) mod win_z of win_col, for win_base below win_z.
* bgn_crc32c_256: crc_out is the reflected CRC-32C register after crc_bytes (1 to 32) low bytes of crc_data, byte 0 first, starting from crc_in. There is no inversion inside, and bytes above crc_bytes are ignored. The bytes are moved to the end of the beat, where leading zero bytes leave a zero register unchanged, so one fixed XOR matrix serves every length.

Column accumulator
------------------

bgn_col_acc (LANES = 192) adds h_i times column rotated by s_i into the syndrome of each layer i whose entry in acc_desc is nonzero, one column word a cycle. A beat presented with acc_valid in cycle t is part of acc_syn0 and acc_syn1 from cycle t + 3 (ACC_LATENCY). acc_clear zeroes both syndromes before the beat of its own cycle is added, with or without acc_valid, and has the same latency. The syndromes are reset to zero. The checker asserts that acc_z lies in 32..192 and that every nonzero shift is below acc_z while acc_valid is high.

Verification
------------

make test-common runs one testbench (dv/common) over all primitives with the checkers bound, against reference code written in C++ in the testbench: every GF(64) product and inverse, 3,000 rotations at Z = 32, 33, 100, 191, 192 and random Z with shifts and bases at 0, Z - 1 and random, the CRC-32C check value and 4,000 random beats of 1 to 32 bytes plus a 4,316-byte message, 3,000 accumulator cycles with clears, random FIFO, RAM and collision traffic over 40,000 cycles, the reset synchronizer and the clock gate.
