Demapper
========

bgn_llr turns the read bits of 16 symbols a cycle into their demapped vectors, the 16 best (cost, symbol) entries and the floor, exactly as the algorithm specification defines them (section Demapper). It is fully pipelined with a fixed latency of LLR_LATENCY = 3 cycles and has no backpressure.

Ports
-----

==============  ====  ==========  ==========================================================
port            dir   width       description
==============  ====  ==========  ==========================================================
clk             in    1           clock
rst_n           in    1           asynchronous reset, active low
llr_cfg_load    in    1           copies llr_cfg_table into the unit at the next edge
llr_cfg_table   in    60          entry k at [6k+5:6k], signed, 0..7 soft levels, 8 hard 0, 9 hard 1
llr_in_valid    in    1           16 symbols this cycle
llr_in_soft     in    1           1: level = 4 hard + 2 soft A + soft B, 0: entry 8 + hard
llr_in_bits     in    288         symbol l at [18l+17:18l] = {soft B, soft A, hard}
llr_in_user     in    USER_W      carried alongside, default 8 bits
llr_out_valid   out   1           llr_in_valid delayed by LLR_LATENCY
llr_out_msg     out   3,328       symbol l at [208l+207:208l], entry e at [13e+12:13e] = {cost, symbol}
llr_out_floor   out   112         symbol l at [7l+6:7l], cost of the 17th candidate
llr_out_user    out   USER_W      llr_in_user delayed by LLR_LATENCY
==============  ====  ==========  ==========================================================

The table is held as sign and magnitude and is reset to all zeros. A load in cycle t applies to symbols presented from cycle t + 1 on, and symbols already in the pipeline keep the table they were read with. A raw entry of -32 is used as -31. Output data is only meaningful while llr_out_valid is high. In bgn_top, llr_cfg_table is the die table that bgn_reg returns for the die named by the scheduler, and llr_cfg_load comes from the scheduler (see the soft engine note, Interfaces).

Datapath
--------

We split the six bits of a symbol into a high half (bits 5 to 3) and a low half (bits 2 to 0). The cost of a candidate is the cost of its high half plus the cost of its low half, and its symbol is the high half pattern above the low half pattern.

* Stage 1 looks up the six bit LLRs, forms the eight half costs of each half and sorts each half by (cost, pattern). The sort counts, for every pattern, how many patterns precede it, and gathers the sorted list with one-hot selects.
* Stage 2 forms candidate (i, j) from high rank i and low rank j. At least (i + 1)(j + 1) - 1 candidates precede it, so only the 34 pairs with (i + 1)(j + 1) <= 17 can be among the 17 best. Each candidate's rank is that constant plus the number of incomparable candidates (one rank lower, the other higher) that precede it, which takes 309 comparators per symbol.
* Stage 3 decodes the ranks 0 to 16 into half ranks and rebuilds each entry's symbol and cost from the sorted halves.

Costs are clamped at 63 inside the unit. Among the candidates that differ from the hard decision in at most two bits there are 22, each costing at most 62, so the 17 best never reach the clamp and the output costs are exact.

Verification
------------

The unit testbench (make test-llr) compares every output with the reference model. The bound checker bgn_llr_chk asserts the framing (valid and user delayed by exactly LLR_LATENCY), and for every valid symbol that the entries are sorted by (cost, symbol), entry 0 has cost 0, the symbols are distinct, the floor is at least the cost of entry 15 and at most 62, and no output bit is unknown.
