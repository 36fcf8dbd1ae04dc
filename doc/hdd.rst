Fast path and syndrome unit
===========================

bgn_hdd decodes hard jobs with the majority-logic algorithm of the algorithm specification (section Hard-decision decoder). It works on one block column of Z symbols a cycle. bgn_syn computes the syndrome, the zero count and the erased flag of every hard plane while it is written to its page, and checks the CRC of decoded data for the output path.

Structure of bgn_hdd
--------------------

The decoder has two engines that share the state memory.

* The front takes one job at a time from the hard job queue and runs its passes: one initialization pass, then one pass per iteration. A pass walks the block columns 0 to Nb-1, one a cycle, through the column pipeline (bgn_hdd_col) and the syndrome accumulator (bgn_col_acc).
* The output engine (bgn_hdd_out) takes a finished job. For a converged decode it claims a free fast slot, then sweeps the columns once, writing the Nb-2 data columns of decisions to the slot and counting flips over all Nb columns. It then offers the result word. Jobs without data (ERASED, REREAD, ABORTED, TIMEOUT) go straight to the result.

The hard plane is copied into its own memory during the initialization pass, so the output sweep never reads the page. We free the page as soon as the initialization pass has read its last column, and the page read port is used by initialization passes only.

Passes
------

Every pass issues one column a cycle and is followed by the accumulator latency. The initialization pass reads the page instead of the state memory and writes decision = hard symbol and reliability = 1. An iteration pass reads the state, forms both votes from the syndromes and check counts of the previous pass and writes the updated state. Both kinds feed the new decisions into the syndrome accumulator, which holds the next syndromes once the last column has been added. At that point the syndromes are copied into the registers that the next pass rotates, and the stop rules are applied.

Check counts
------------

The check counts of the algorithm specification are gathered beside the syndromes. In every iteration pass, each lane raises a flag when both of its offsets are nonzero (a = 0). The count accumulator (bgn_hdd_cnt) rotates the 192 flags of a column into check order with the column's shift, once per layer, and adds them into one 2-bit saturating counter per check. A zero entry adds nothing. The accumulator has the latency of bgn_col_acc, so its sums are complete in the same cycle as the syndromes and are copied with them into the count registers (cnt0_q and cnt1_q). The initialization pass raises no flags, so the counts that the first iteration reads are all 0.

The next pass rotates the counts back into column order at S3 with the same amount as the syndromes, and the update at S4 reads the two counts of each lane. The counts add 768 flops for the sums, 768 for the copies and about 1,400 pipeline flops. They use four more instances of bgn_rot_col (one per layer in each direction), with each count or flag in the low bits of a symbol lane. The unused lane bits are constant, so synthesis removes them.

The front samples HDD_MAX_ITER and the early-stop disable bit when it takes the job. A budget of 0 is treated as 1 and one above 16 as 16. After each pass, with t the number of iterations run:

* a killed job ends with ABORTED or TIMEOUT, no data and 0 iterations,
* with early stop enabled, a zero syndrome ends the decode with success after t iterations (t = 0 after the initialization pass),
* at t = HDD_MAX_ITER the decode ends, with success exactly when the syndrome is zero,
* otherwise the next iteration starts.

A success leaves with has_data = 1 and status OK_FAST, and the output path then checks the CRC. A failure leaves as REREAD with no data. The output path hands such a job, or a success whose CRC does not match, to the soft engine when CTRL.fallback was set at dispatch (see the soft engine note, Job flow), and completes it otherwise.

Output and initialization together
----------------------------------

When a decode ends and the next job is already queued, the next job's initialization pass runs during the output sweep of the finished job. Two rules keep them apart:

* An initialization pass may start only once the output sweep of the previous job has started (its slot is claimed). Both walk the columns upwards and the pass writes a column 5 cycles after issuing it, so every column is read by the output sweep before it is overwritten.
* An iteration pass waits while the output engine is sweeping, because both read the state memory. This costs cycles only when the finished job has more columns than the new job's initialization pass.

Kill handling
-------------

The kill mask is checked when a job is taken and after every pass. A job that is marked when it is taken completes ABORTED (or TIMEOUT) without decoding, and its page is freed at once. A running job stops at the end of the current pass and its decisions are discarded. Once a converged job has been handed to the output engine it is no longer checked here. Its output sweep completes and the result is sent with has_data = 1, and the output path, which sees the same kill mask, completes it ABORTED or TIMEOUT and releases its slot. The slot claim is therefore never taken back by bgn_hdd.

Pipeline
--------

A column enters at S0 and its decisions are part of the accumulator output at S7.

=====  ======================================================================================
stage  work
=====  ======================================================================================
S0     column index to the code table read port
S1     descriptor returns, rotation amounts Z - s and inverse coefficients
S2     both layer syndromes rotated into column order (bgn_rot_col), coefficient basis formed, page read issued during initialization
S3     rotated syndromes scaled by the inverse coefficient, counts rotated, state read issued
S4     votes, counts and update table, new decisions and a = 0 flags into the accumulators
S5     state written, hard plane written during initialization
S4+3   accumulator output complete, stop rules applied
=====  ======================================================================================

The command unit registers the page and column of a page read before it reaches the page RAMs, so the read is issued at S2 and its word arrives at S4 with the state word. The rotators and the scaling each have a stage of their own. The coefficient basis is the inverse coefficient times x^0 to x^5. It is formed once per column, and each lane then scales with AND and XOR alone, without a field reduction of its own. The next pass issues its first column in the cycle after the stop rules, so a pass costs Nb + 7 cycles.

The output sweep reads the state and hard-plane memories at O0, writes the slot and forms the flip bits at O1, counts them in two stages and adds them to the 16-bit flip counters at O3.

Memories
--------

=============  =====================  ================================  ====================
memory         size                   written by                        read by
=============  =====================  ================================  ====================
state          36 x 1,536 bits, 1R1W  every pass (S5)                   iteration passes (S3), output sweep
hard plane     36 x 1,152 bits, 1R1W  initialization pass (S5)          output sweep
=============  =====================  ================================  ====================

A state word holds the 192 decisions (6 bits each) in the column word layout, followed by the 192 reliabilities (2 bits each). Lanes at Z and above hold zero decisions, because the page lanes there are zero and their votes always agree. Both memories sit behind bgn_ram_1r1w.

Reduced configuration
---------------------

The figures above are those of the full-size build. For layout, the same RTL is also built with BGN_REDUCED, which sets the largest circulant to 32. Every width that follows the largest circulant is taken from the size header (bgn_size.vh), so the full-size build does not change. The code loader then accepts only Z = 32, so every lane is live. make test-hdd-reduced and make test-syn-reduced run the two testbenches at this size (see the test plan, Reduced configuration).

=======================================  ==============  ===========
item                                     full size       reduced
=======================================  ==============  ===========
cmd_pg_rd_data, hdd_slot_wr_data         1,152 bits      192 bits
state memory                             36 x 1,536      36 x 256
hard-plane memory                        36 x 1,152      36 x 192
check counters per layer                 192             32
flip count of one column                 11 bits         8 bits
=======================================  ==============  ===========

The other ports, the pass length and the result word are the same in both builds.

Throughput
----------

On the default code (Nb = 32, Z = 192) with early stop disabled and 16 iterations, a job takes 17 passes of 39 cycles plus 3 cycles to hand over, which is 666 cycles per codeword in steady state against the target of 819. We measured this in a unit-level Verilator simulation of bgn_hdd alone, with 24 back-to-back jobs with 3 bit errors each, an output path that accepts every result and frees every slot at once, and the interval between consecutive results taken from the fifth result on. Every interval was 666 cycles. That simulation has no make target. ``make perf-fast`` measures the same case at the instance top, with the check counts, and gave 666.6 cycles per codeword (2.46 GB/s of sectors) in its last run. The counts do not change the pass length.

Error rates
-----------

``make model-hdd-rates`` decodes random frames of the default code with the model's fast path (16 iterations, early stop) and counts frames that do not converge (failed) and frames that converge to another codeword (wrong), which the CRC catches. The binary symmetric channel (BSC) flips each codeword bit with the raw bit error rate. The NAND rows take the hard read of the NAND read model at the given cell-voltage sigma. We ran it with ``HDD_RATE_FRAMES=10000`` on the update rule without check counts (before) and with them (after).

==========  ============  ==============  ==============  =================
channel     raw BER       FER before      FER after       iterations after
==========  ============  ==============  ==============  =================
BSC         1.0e-5        1.1e-3          0               0.30
BSC         2.0e-5        4.5e-3          0               0.53
BSC         5.0e-5        2.4e-2          6.0e-4          0.88
BSC         1.0e-4        9.0e-2          2.4e-3          1.14
BSC         2.0e-4        3.0e-1          1.4e-2          1.72
BSC         3.0e-4        5.5e-1          5.2e-2          2.80
BSC         5.0e-4        8.7e-1          2.2e-1          5.96
BSC         7.0e-4        9.8e-1          4.6e-1          9.62
BSC         1.0e-3        9.99e-1         8.0e-1          13.96
NAND 0.045  5.5e-5        1.8e-2          2.0e-4          0.82
NAND 0.050  2.3e-4        2.6e-1          1.3e-2          1.62
NAND 0.055  6.8e-4        5.4e-1          5.2e-2          2.78
==========  ============  ==============  ==============  =================

The FER columns count failed and wrong frames together, out of 10,000 frames per point. With the counts, wrong frames appear from a raw bit error rate of 3e-4 on (4 at 3e-4 and 47 at 1e-3), where the run before had one, at 5e-4. The fast path now decodes about 99.8% of frames at 1e-4 and 98.6% at 2e-4.

The sent word of a row is a repeated byte, and the NAND read model's error rate depends on the stored bits, so a NAND row does not behave like the BSC row at its nominal raw error rate. Both columns use the same words.

We traced one remaining failure at 1e-4, and it started with a wrong flip in the first iteration. A clean symbol whose two checks both held an error saw two equal wrong votes (about 1 chance in 63 for such a symbol) and took that value. This left three wrong symbols in one check whose contributions cancel, so each of them was the one wrong symbol of an unsatisfied check in which every symbol sees the same votes, and the decode could not continue. We have not classified the other failures. A pair of errors that cancel in their shared check fails for the same reason (see the algorithm specification).

bgn_syn
-------

The stream part takes the column words on cmd_col_* as the command unit writes them. A column may arrive in every cycle, and pages may follow back to back. bgn_top addresses the column's descriptor in bgn_reg with the command unit's code and index (cmd_col_code, cmd_col_idx), so the lookup does not pass through bgn_syn, and the descriptor (reg_syn_col_desc) arrives one cycle after the column, when the column enters bgn_col_acc. bgn_syn has no output that follows an input without a register. The zero count of a column is 6Z minus its ones, since lanes at Z and above are zero. The threshold (reg_erased_thr) is sampled with the first column of each page. The answer on syn_page_* is valid 5 cycles after the page's last column:

===============  ====================================================
output           meaning
===============  ====================================================
syn_page_idx     page of the answer
syn_page_zero    both layer syndromes are zero
syn_page_erased  zero bits among the 6N codeword bits <= threshold
===============  ====================================================

The columns of a page must arrive in order, starting at column 0 with cmd_col_first and ending with cmd_col_last, all with the same page and code. A page starts only after the previous one has ended. The bound checker bgn_syn_chk asserts these rules, a known descriptor in the cycle after every column, one answer for every page at the stated latency, and the framing of the CRC stream below.

The CRC part takes 1 to 32 bytes a beat on syn_crc_in_*, with no gaps required. A stream opens with syn_crc_in_first and closes with syn_crc_in_last, and the next one may open in the following cycle. It runs the CRC-32C over all D data bytes, including the four stored CRC bytes, and compares the register with the residue 0xB798B438. That value remains exactly when the stored CRC matches the CRC of bytes 0 to D-5, so the stored bytes need no alignment to a beat. syn_crc_done is a one-cycle pulse 2 cycles after the beat with syn_crc_in_last, and syn_crc_ok is valid with it and held until the next answer.

``make test-syn`` runs bgn_syn with its checker against the model. It sends 400 pages on eight codes (codewords, words with one symbol error, random words and nearly erased pages, back to back or with gaps) and 200 CRC streams of 24 to 5,023 bytes (about half of them with a matching stored CRC). The testbench answers the descriptor lookup as bgn_reg does, from the column code and index it drives. It resets the unit 17 times: once in the middle of a page and a stream, and 16 times in the middle of a page or 0 to 3 cycles after a page's last column, with the next page starting 0 to 3 cycles after the release.

Synthesis
---------

``make synth-hdd`` and ``make synth-syn`` run the unit synthesis flow on bgn_hdd and bgn_syn at full size (192 lanes, 36 block columns). In bgn_hdd the RAM wrapper maps the state memory onto 24 fakeregfile_64x64 macros and the hard-plane memory onto 18 more. The cell counts and the cell area below leave the macros out. bgn_syn holds no memory. The last runs of both targets, bgn_syn without the column lookup of bgn_reg, are given in the unit synthesis note (section Port-to-port paths). The table below is from earlier runs of the same targets, bgn_hdd with the check counts, and is the only source of the flop counts and areas.

=======================  ================================  ============================
figure                   bgn_hdd (synth-hdd, earlier)      bgn_syn (synth-syn, earlier)
=======================  ================================  ============================
cells                    329,827 and 42 macros             129,961
flops                    19,066 (3,121 with reset)         7,546 (2,313 with reset)
standard-cell area       37,504 um2                        15,321 um2
macro area               9,632 um2                         none
worst setup slack        +1,093.7 ps                       +1,307.1 ps
synthesis and timing     1,056 s                           250 s
=======================  ================================  ============================

Both units meet 400 MHz at the slow corner, so no stage was added and a pass still costs Nb + 7 cycles. This includes the zero test of the 2,304 syndrome bits ahead of the stop rules and the CRC register loop. The check counts add about 61,000 cells and 2,900 flops to bgn_hdd. They are rotated at S3 beside the scaling and registered before the update at S4, so they do not lengthen a path. In that run the worst path of bgn_hdd is the write enable of the 18 hard-plane macros, which one inverter drives without buffering. It is left to the buffering at placement. The worst path through logic runs from the state memory's read data through the update at S4 into the registers behind it (+1,367 ps). The run times were measured on a shared machine and vary with its load.
