Release notes
=============

Release 1.0
-----------

Release 1.0 is the first complete Bongor-NBLDPC instance. Every unit of the architecture sits in bgn_top and runs at the top level, and the full-size build is the product. The release contains:

- the RTL of bgn_top with its units bgn_reg, bgn_cmd, bgn_pwr, bgn_syn, bgn_hdd, bgn_dma, bgn_enc and the soft engine (bgn_sch with bgn_llr and sixteen bgn_cnu lanes), the shared primitives of ``rtl/common``, the bound checkers and the file lists ``rtl/bgn_top.f``, ``rtl/bgn_top_chk.f`` and ``rtl/bgn_top_reduced.f``,
- the C++ reference model with the bit-exact fast path, demapper and EMS, the floating-point EMS, the full-vector log-domain SPA and the probability-domain SPA, and the default code table with its generator,
- the top-level Verilator testbench with its bus models, the unit testbenches, the galois checks, the SymbiYosys proofs, the mutant table and the coverage report,
- the synthesis flow (``make synth-<unit>`` and ``make synth-top``), the layout flow (``make pnr``) and the gate-level checks,
- the software header ``sw/bgn_regs.h`` with the register offsets and fields.

Software can tell the release from the read-only register VERSION at offset 0x0028, which reads 0x00010000. Bits [31:16] hold the major number (1) and bits [15:0] the minor number (0). A write to VERSION is refused with PSLVERR like a write to any read-only register (see the interface specification, Registers). The top-level test ``registers`` checks the value and the refused writes, and the testbench compares the offsets and fields of the software header with its own at compile time.

Features
--------

Every feature that the requirements ask for is built. Top-level tests are named as they are registered in the top-level testbench (``+test=<name>``), and unit tests by their make target, with the case name in parentheses where the testbench names its cases. Every top-level test also checks each completion against the model field by field.

.. list-table::
   :header-rows: 1
   :widths: 22 30 8 40

   * - feature
     - RTL
     - state
     - tests
   * - code table of eight codes, 2 block rows, 3 to 36 block columns, Z from 32 to 192, shift and GF(64) coefficient per nonzero circulant
     - bgn_reg_code
     - built
     - ``code_loader``, ``code_reload``, ``clear_race``, ``odd_z``, ``wide_then_narrow``, ``small_codes``
   * - loader checks (staircase or full parity block, shifts, coefficients, starting groups, parity invertibility)
     - bgn_reg_loader
     - built
     - ``code_loader``, ``full_parity_loop_zero``, ``parity_loop_orders``, ``make test-galois`` (parity structure of the default code)
   * - default code, 2 x 32 with Z = 192
     - no RTL of its own. The table belongs to the model and is loaded into bgn_reg_code over APB like any other code
     - built as a code table
     - ``correctable``, ``perf_fast``, ``perf_soft``, ``make test-galois``
   * - AXI4-Stream command port, header checks, 8-page read pool, backpressure on the header beat
     - bgn_cmd_parser, bgn_cmd_gearbox, bgn_cmd_pool, bgn_cmd_pages
     - built
     - ``malformed_headers``, ``duplicate_tag``, ``soft_cut_in_plane_a``, ``stop_at_last_beat``, ``random_traffic``
   * - job kinds (hard decode, soft decode, encode, abort)
     - bgn_cmd_parser, bgn_cmd_pool
     - built
     - ``correctable``, ``soft_decode``, ``encode``, ``abort_stages``
   * - abort by header or by the ABORT register
     - bgn_cmd_tracker (marking), bgn_reg, and the stop logic of bgn_hdd, bgn_sch_ctl, bgn_dma and bgn_enc
     - built
     - ``abort_stages``, ``abort_twice``, ``abort_storm``, ``soft_abort``, ``abort_overlap``, ``encode_stop_queued``, ``encode_stop_late``, ``make test-sch`` (abort)
   * - 32-entry tag tracker, one completion per accepted job
     - bgn_cmd_tracker, bgn_cmd_cplq
     - built
     - ``duplicate_tag``, ``completion_races``, ``random_traffic``, proof tracker-prove (``make prove``)
   * - per-job cycle limit
     - bgn_cmd_tracker (sweeper)
     - built
     - ``timeout``, ``timeout_stages``, ``soft_timeout``, ``encode_timeout_taken_in``
   * - fast path, one block column a cycle, at most 16 iterations, early stop
     - bgn_hdd, bgn_hdd_col, bgn_hdd_cnt, bgn_hdd_out, bgn_hdd_popcount
     - built
     - ``clean_codeword``, ``correctable``, ``uncorrectable``, ``perf_fast``, ``make test-hdd``
   * - demapper, 3-bit read level to 6-bit bit LLR, 64-entry symbol vector sorted to the 16 best, tie rule at the 16th entry
     - bgn_llr, bgn_llr_sym, bgn_llr_half
     - built
     - ``demap_ties``, ``soft_table_floor``, ``make test-llr`` (tie_sweep, hard_input, extreme_values)
   * - 16 EMS check-node lanes with 16 entries, forward-backward from bubble-check ECNs
     - bgn_cnu, bgn_cnu_lane, bgn_cnu_ecn, bgn_cnu_fwd_slot, bgn_cnu_bwd_slot, bgn_cnu_seq
     - built
     - ``make test-cnu`` (equal_costs, ties_at_16, saturated, chain_repeats), ``random_soft``
   * - layered scheduler with posterior memory and compressed c2v storage in RAM macros
     - bgn_sch, bgn_sch_ctl, bgn_sch_seq, bgn_sch_rd, bgn_sch_v2c, bgn_sch_v2c_lane, bgn_sch_vnu, bgn_sch_vnu_lane, bgn_sch_mem, bgn_sch_wb, bgn_sch_slot
     - built
     - ``soft_decode``, ``first_touch``, ``soft_odd_codes``, ``perf_soft``, ``make test-sch`` (soft_default, back_to_back, odd_codes, throughput, random), ``make test-sch-v2c``, ``make test-sch-vnu``
   * - syndrome test after every layer for early stop
     - bgn_sch_syn, bgn_sch_syn_rot
     - built
     - ``early_stop_layer0``, ``early_stop_each_layer``, ``make test-sch-syn``, ``make test-sch`` (layer_stop)
   * - soft fallback by hard-input EMS, REREAD, soft job from the stored read planes
     - bgn_cmd_pool (hand-over), bgn_sch_ctl
     - built
     - ``fallback``, ``soft_decode``, ``soft_short_outcomes``, ``make test-sch`` (fallback_default)
   * - stream syndrome and erased-page detection while a page loads
     - bgn_syn, bgn_col_acc
     - built
     - ``erased_page``, ``clean_codeword``, ``make test-syn``
   * - CRC-32C check before any data reaches DRAM, miscorrection reported UNCORRECTABLE
     - bgn_syn, bgn_crc32c_256, bgn_dma
     - built
     - ``crc_mismatch``, ``soft_decode``, ``write_queue_full``, ``make test-syn``
   * - encoder at 32 bytes a cycle, sector read over AXI4, data and parity on the encoder stream
     - bgn_enc, bgn_enc_disp, bgn_enc_front, bgn_enc_solve, bgn_enc_pack, bgn_enc_buf, bgn_dma_rd
     - built
     - ``encode``, ``reset_encode``, ``full_parity_loop_zero``, ``make test-enc``, ``make test-galois-enc``
   * - 256-bit AXI4 master, 16 bursts outstanding each way, INCR bursts of at most 16 beats that never cross 512 bytes, one ID per direction, error responses per job
     - bgn_dma_wr, bgn_dma_rd
     - built
     - ``completion_races``, ``dma_error``, ``stray_axi_responses``, ``rlast_early``, ``rlast_missing``, ``rlast_overrun``, ``rlast_overrun_pause``, ``stray_r_while_stalled``, ``make test-enc``
   * - completions with tag, status, path, iterations and flip counts, in order within a path
     - bgn_cmd_cplq, bgn_dma_wr, bgn_hdd_out, bgn_dma_soft
     - built
     - ``completion_races``, ``statistics``, ``random_traffic``, ``random_soft``
   * - level interrupt
     - bgn_reg
     - built
     - ``irq``, ``duplicate_tag``, ``code_loader``
   * - statistics counters, saturating and cleared by a write
     - bgn_reg_stats
     - built
     - ``statistics``, ``statistics_clear``, ``clear_then_read``, ``soft_idle_enable``, ``abort_storm``
   * - register map over APB4 (control, budgets, cycle limit, erased threshold, status, VERSION)
     - bgn_reg
     - built
     - ``registers``, ``reset_ports``
   * - iteration budgets and tables changed in operation, taking effect at the next job
     - bgn_reg, sampled at dispatch by bgn_hdd, bgn_sch_ctl and bgn_cmd_pool (fallback bit)
     - built
     - ``budget_change``, ``budget_live``, ``ems_budget_live``, ``table_rewrite``
   * - per-die LLR tables
     - bgn_reg_llr
     - built
     - ``registers``, ``soft_table_floor``, ``table_rewrite``
   * - AMBA Q-channel
     - bgn_pwr
     - built
     - ``qchannel_header``, ``qchannel_races``, ``qchannel_token``, ``single_job_idle``, proof pwr-prove (``make prove``)
   * - clock enable per engine, gated when idle
     - bgn_pwr, bgn_clk_gate
     - built
     - ``fast_enable_drop``, ``output_enable_drop``, ``encoder_enable_drop``, ``soft_enable_drop``, ``soft_idle_enable``, ``power_share``, ``output_share``
   * - soft-decode token, no soft-engine SRAM access without it
     - bgn_sch_ctl, asserted by the bound checker of bgn_sch
     - built
     - ``token_withheld``, ``qchannel_token``, ``reset_soft``, ``abort_overlap``, ``make test-sch`` (token)
   * - saturating LLRs and costs
     - bgn_llr_sym, bgn_cnu_lane, bgn_sch_v2c_lane, bgn_sch_vnu_lane
     - built
     - ``soft_table_floor``, ``make test-llr`` (extreme_values), ``make test-cnu`` (saturated), ``make test-sch-v2c``, ``make test-sch-vnu``
   * - reset with synchronized deassertion, no transfer accepted while in reset
     - bgn_rst_sync in bgn_top
     - built
     - ``reset_ports``, ``reset_mid_traffic``, ``reset_encode``, ``reset_soft``, ``random_reset``, ``random_soft_reset``, ``make test-syn``
   * - reduced configuration for layout (largest circulant 32, four check-node entries)
     - BGN_REDUCED and BGN_REDUCED_NM of the size header, bgn_top from ``rtl/bgn_top_reduced.f``
     - built
     - ``make test-top-reduced``, ``make test-reduced``, ``make test-cnu-reduced``

Measured figures
----------------

Figures are taken on the default code at 400 MHz from runs of the release commit, or of the commit that the table names, and decoded user data is counted as the 4,096-byte sector of each codeword. The targets are those of the requirements. The requirements give CI one aim, which we apply on two cores and on eight.

.. list-table::
   :header-rows: 1
   :widths: 28 36 20 16

   * - figure
     - target
     - measured
     - make target
   * - fast-path throughput, every codeword 16 iterations, input at full stream rate
     - at least 2.0 GB/s of decoded user data per instance
     - 666.6 cycles per codeword, 2.46 GB/s (CI run on commit 0625ebe)
     - perf-fast
   * - soft throughput, every codeword 8 iterations
     - at least 250 MB/s per instance
     - 6,287.5 cycles per codeword, 260.6 MB/s (CI run on commit 0625ebe)
     - perf-soft
   * - soft clock-enable share, sustained read stream with 99% of codewords decoded on the fast path
     - under 3% of cycles
     - 1.59% at one codeword per 819 cycles (CI run on commit 0625ebe)
     - perf-power
   * - clock-enable drop of an idle instance after its queue empties
     - every enable off within 16 cycles
     - encoder 15, fast path 9, soft engine 12, output path 14 cycles (CI run on commit 0625ebe)
     - perf-power
   * - encoder output rate
     - 32 bytes a cycle
     - 144.00 cycles per codeword, 32 bytes a cycle, on the testbench's draw of DRAM latencies (CI run on commit 0625ebe; the latency condition is in the encoder note, Throughput)
     - test-enc
   * - bit-exact EMS against floating-point EMS of the same message length and iteration cap, BPSK over AWGN
     - within 0.1 dB at FER 1e-2, 5,000 frames per point
     - bit-exact 4.621 dB, float 4.643 dB, gap -0.022 dB (commit 597c732, model sources those of the release, 23 min 17 s on three threads)
     - fer
   * - bit-exact EMS against floating-point EMS of the same message length and iteration cap, NAND read model
     - within 0.1 dB at FER 1e-2, 5,000 frames per point
     - bit-exact sigma 0.0755, float 0.0751, gap -0.044 dB (same run)
     - fer
   * - whole-instance synthesis and timing
     - 400 MHz on ASAP7 with no failing path, fixed in the RTL and not by relaxing the clock
     - met: +29.0 ps (v2c lane), 6,064,587 cells, 45 min 40 s beside other runs, commit 86ccf47
     - synth-top
   * - CI on two cores (lint, test, elab, coverage, formal, mutants)
     - aims at half an hour
     - 3,716 s, 7 passed, 0 failed (commit a9cd4da, alone on the machine); misses the half-hour aim
     - .ci/run
   * - CI on eight cores (lint, test, elab, coverage, formal, mutants)
     - aims at half an hour
     - 1,138 s, 7 passed, 0 failed (commit a9cd4da, alone on the machine)
     - .ci/run
   * - mutants
     - every survivor of the one-line RTL faults gets a new test or is proved equivalent, at most two waived, each with a reason
     - 58 of 60 killed, M01 and M32 waived with traced reasons
     - mutants
   * - coverage
     - 90% of the RTL lines and branches, every exclusion with a reason, and every cover point of the test plan
     - reachable lines and branch points 100% in every unit, 134 of 136 cover bins hit, the other two unreachable
     - coverage
   * - long random seeds and regression runs
     - every test passes, since a test that has passed must keep passing
     - passed in 7 min 35 s (commit bf0cc0b)
     - regress
   * - top-level tests on the reduced configuration
     - every test that has passed keeps passing
     - 51 of 51 entries pass, 2,508 completions, 4 min 31 s (commit bf0cc0b)
     - test-top-reduced
   * - fast-path, syndrome and scheduler testbenches on the reduced configuration
     - every test that has passed keeps passing
     - test-reduced passes in 3 min 10 s and test-cnu-reduced in 11 s (commit bf0cc0b)
     - test-reduced

Sign-off
--------

Layouts (make pnr, both corners, under the port clock and the port times of ``syn/port_budgets.tcl``): routed, DRC clean and without negative slack are bgn_pwr and bgn_reg (commit 86ccf47), bgn_sch_v2c_lane, bgn_sch_vnu_lane, bgn_llr_sym and bgn_cnu_lane at four entries, and the reduced bgn_syn and bgn_hdd. The reduced bgn_cmd is a miss after two attempts and a third run under the port times (-56.1 ps of WC setup after CTS). The reduced bgn_enc and bgn_dma reached CTS with positive slack at both corners and were not routed. The reduced bgn_sch was not laid out, and bgn_llr, bgn_cnu and bgn_sch are not assembled from their blocks. Each unit's netlist has passed a top-level test with the rest of bgn_top as RTL, those of bgn_cmd, bgn_reg and bgn_pwr on commit 86ccf47 and the others on commit 014083c, and the whole netlist has not run in one test. The whole instance meets 400 MHz in synthesis on commit 86ccf47. The layout table of the README gives every figure.

Known issues
------------

The Known issues list of the README is the list of this release, and every sign-off item that did not complete is given there with its best figure.
