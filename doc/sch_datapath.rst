Scheduler datapath units
========================

The variable-node arithmetic of the soft engine sits in three pipelines that bgn_sch instantiates once each: bgn_sch_v2c forms the v2c messages of a slot, bgn_sch_vnu turns the returned c2v into the stored c2v, the new posteriors and the decisions, and bgn_sch_syn keeps the syndromes of both layers. Each takes one slot of sixteen lanes a cycle, has a fixed latency and no backpressure. Their ports are listed in the soft engine note (section Scheduler datapath units), and every value they produce is defined by the algorithm specification (sections Messages, Compressed c2v, Variable node and Syndrome). The C++ model is the reference bit for bit.

All three take their inputs straight into the first stage of logic, so the scheduler should drive them from flops or RAM outputs. Only the valid bits, the syndromes and the report flags are reset. Message data in the pipelines is not reset and is meaningful only beside a valid bit. Every lane computes, and masking a lane is the scheduler's business, except in bgn_sch_syn, which uses ssyn_upd_mask itself.

=============  =================  =======
unit           latency            stages
=============  =================  =======
bgn_sch_v2c    SCH_V2C_LATENCY    3
bgn_sch_vnu    SCH_VNU_LATENCY    3
bgn_sch_syn    SCH_SYN_LATENCY    3
=============  =================  =======

A slot presented in cycle t leaves in cycle t + 3. The latencies are localparams of the units and the bound checkers take them from there. The parameter LANES (default 16) is lowered only for smaller testbench builds (SCH_VNU_TB_LANES). The reduced configuration keeps 16 lanes.

Widths
------

The cost widths inside the three units, and the ports of bgn_sch, bgn_cnu and bgn_llr, are declared from the shared definitions, so a wider posterior or a wider increment is a change of one localparam. The posterior has its own cost width, so that it can be made wider than a message without touching the check node. Two places keep numbered widths: the ports of the elementary check node (bgn_cnu_ecn) and the symbol sort of the demapper (bgn_llr_sym and bgn_llr_half, with 5-bit magnitudes and 6-bit half costs). A wider message or bit LLR must change those as well.

==================  =====  ==================================================================
localparam          value  use
==================  =====  ==================================================================
BGN_LLR_W           6      die table entry
BGN_COST_W          7      demapped vector, v2c, ECN and c2v costs, clamp at BGN_COST_MAX
BGN_POST_W          7      posterior costs and floor, clamp at BGN_POST_MAX, at least BGN_COST_W
BGN_INC_W           4      stored c2v increment, clamp at BGN_INC_MAX
==================  =====  ==================================================================

Derived widths: a message entry is BGN_ENTRY_MSG_W = 6 + BGN_COST_W bits (13), a posterior entry BGN_POST_ENTRY_W = 6 + BGN_POST_W bits (13), a stored c2v word BGN_C2V_W = 16 x 6 + 15 x BGN_INC_W bits (156) and a posterior memory word BGN_POST_WORD_W = 16 x BGN_POST_ENTRY_W + BGN_POST_W bits (215). Every value is clamped where the specification clamps it and is held wide enough before the clamp, so nothing wraps.

The demapper's 17 best costs never exceed 62, so the first-touch path widens them to posterior entries with zeros and no clamp.

v2c former
----------

bgn_sch_v2c_lane holds one lane. The stored c2v is read back as in the specification, with cost 0 at entry 0 and each later cost the previous one plus its increment, clamped at BGN_COST_MAX. Fifteen increments of up to 15 reach 225, so the clamp does act. Because no increment is negative, clamping every partial sum equals clamping the plain prefix sum, and the lane builds an 8-bit prefix chain with one compare per entry instead of a saturating adder chain.

============  ==================================================================================
stage         work
============  ==================================================================================
1             decompress, compare every posterior symbol with the 16 c2v symbols, pick the first match (or entry 15, the floor), c_k = cost - C_old(x) in BGN_POST_W + 1 signed bits
2             minimum of the 16 c_k by a balanced tree, c_k - m, clamp at 127
3             stable rank by 120 comparators and a count of ones, gather with one-hot selects, multiply the symbols by h
============  ==================================================================================

With v2c_in_c2v_zero set, C_old is 0 for every entry. The c_k range from -BGN_COST_MAX to BGN_POST_MAX and c_k - m from 0 to their sum, so both are held in BGN_POST_W + 1 bits before the clamp at BGN_COST_MAX. Ties in stage 3 keep posterior order because entry j counts as ahead of entry i when j < i and its cost is not larger, or j > i and its cost is smaller.

Variable-node update
--------------------

bgn_sch_vnu computes h^-1 once and shares it with sixteen bgn_sch_vnu_lane instances.

============  ==================================================================================
stage         work
============  ==================================================================================
1             divide c2v and v2c symbols by h, compress the c2v and decompress it again, symbol matches (v2c against c2v, v2c against earlier v2c, c2v against earlier c2v)
2             32 candidate sums with the floor rule, stable rank among the live candidates
3             gather ranks 0 to 16, subtract the smallest sum, clamp, floor, decision
============  ==================================================================================

The candidates are the 16 v2c entries in v2c order followed by the 16 c2v entries in c2v order. A v2c entry is live when its symbol does not occur earlier in the v2c. A c2v entry is live when its symbol occurs neither in the v2c nor earlier in the c2v, which removes the fill entries that repeat the last kept symbol. A fill entry decompresses to exactly the c2v floor, so it would rank behind or level with every v2c candidate anyway, but the rule is built in full and the testbench also sends repeats below the fill cost. Symbol matches use the check-domain symbols, because multiplying by h^-1 keeps equality, so they run beside the dividers.

The sum of a v2c candidate is its own cost plus the decompressed cost of the first c2v occurrence of its symbol, or the c2v floor (decompressed entry 15). The sum of a c2v candidate is the v2c floor (v2c entry 15) plus its decompressed cost. Sums need BGN_COST_W + 1 bits, and the new posterior costs and floor are clamped at BGN_POST_MAX.

The c2v candidates all carry the same v2c floor and their decompressed costs never decrease, so among themselves they are already in candidate order. Their 120 pairs take no comparator, which leaves 376 comparators a lane. Rank 16, when a 17th live candidate exists, limits the floor, which is min(17th sum - m, v2c floor + c2v floor - m) clamped at BGN_POST_MAX. The decision is the symbol of entry 0.

Increments are formed from the CNU output as the specification gives them. An entry whose symbol equals the one before it is compaction fill and gets a zero increment, so the fill reads back at the last kept cost, which is then the c2v floor. Any other entry gets min(cost_k - cost_k-1, BGN_INC_MAX). The symbols are compared in the check domain, beside the dividers. The CNU output is sorted, so the difference is never negative, and the checker asserts that. The read-back in stage 1 uses the same clamped prefix sum as the v2c lane.

Syndrome tracker
----------------

bgn_sch_syn holds S_0 and S_1 as 2 x BGN_Z_MAX symbols in flops (2 x 192, or 2 x 32 in the reduced build). For layer i with a nonzero entry (shift s, coefficient h) in the descriptor, an update adds h times (old ^ new) of every live lane l to row (base + l - s) mod Z.

============  ==================================================================================
stage         work
============  ==================================================================================
1             old ^ new of live lanes, times h per layer, start row (base - s) mod Z and wrap point Z - start
2             bgn_sch_syn_rot places the 16 lanes at the start row and XORs them into the syndromes
3             the syndromes are compared with zero in the cycle after the update marked last, and the result is registered
============  ==================================================================================

bgn_sch_syn_rot shifts the lanes below the wrap point by start mod 16 into a 32-lane window and drops that window into the block start / 16 and the block above it. The lanes at or past the wrap point are shifted down by the wrap point into rows 0 to 15. No row at or above Z is ever written, so the zero test can cover all BGN_Z_MAX rows of both layers whatever Z is.

The test sees exactly the updates up to the one marked last, because the next update reaches the syndromes one cycle after the test has sampled them. Updates that follow it directly are applied normally.

ssyn_clear zeroes the syndromes at the end of its cycle. It also drops every update presented before it that has not yet reached the syndromes, and every report that has not yet left. An update presented in the clear cycle itself is applied to the cleared syndromes, so a codeword can start in the same cycle as the clear.

Verification
------------

Each unit has a Verilator testbench in dv/schdp that links the model library. Every output bit is compared with the model, every slot must leave exactly 3 cycles after it entered, and a failure prints the scenario, seed, cycle, inputs, expected and seen values. The tests run with assertions on and random initial state, and each one also resets the unit with slots in flight and checks that nothing leaves afterwards.

=============  ==================================================================================
target         stimulus
=============  ==================================================================================
test-sch-v2c   9,100 slots: posteriors from the model demapper and from model updates, c2v from the model check node (scaled and compressed), words built from the posterior symbols with repeated and fill symbols, all-equal costs, saturation past 127, c2v_zero, random gaps
test-sch-vnu   9,100 slots: v2c from the model v2c of random posteriors, c2v from the model check node, c2v drawn from the v2c symbols with fill repeats, repeats below the fill cost, disjoint symbol sets (32 candidates), full overlap (16 candidates), all-equal costs, large cost steps
test-sch-syn   2,100 tests over 68,000 updates: random codes with Z from 32 to 192 (multiples of 16 and others) and zero entries, random windows and masks, wrapping windows split in two, codes with twin columns and codewords of the default code so that both results occur, tests followed directly by further updates, clears around tests and beside updates
=============  ==================================================================================

make test-reduced runs the three testbenches again with BGN_REDUCED, with the syndrome tracker on codes at Z = 32 (see the test plan, Reduced configuration). The v2c and VNU testbenches run all sixteen lanes. Both link the lane libraries of the top model instead of Verilating the lanes from source, so each builds in about a minute. A flat sixteen-lane VNU model took the better part of an hour to compile. SCH_VNU_TB_LANES sets a smaller VNU build.

The expected test result is the model syndrome of the decision vector that the testbench keeps. About one test in five expects zero.

The bound checkers assert the framing (out valid is in valid delayed by the latency, and a report follows an update marked last), known control inputs and outputs, and these rules:

* In bgn_sch_v2c, h is nonzero and every output message is sorted with cost 0 at entry 0. Its costs equal, in order, the v2c costs that the checker recomputes from the inputs with the read-back clamp and the v2c clamp.
* In bgn_sch_vnu, h is nonzero and both input messages are sorted. Every stored increment follows the compression rule above (zero for a repeated symbol, else the cost step clamped at BGN_INC_MAX). The decision equals the symbol of posterior entry 0. When the v2c symbols of a lane were distinct, as those of a real posterior are, the new posterior is sorted with distinct symbols and cost 0 at entry 0, and its floor is at least its entry 15 cost. Masked lanes may carry any v2c, which is why this rule is conditional.
* In bgn_sch_syn, Z lies in 32 to BGN_Z_MAX, the base is below Z, and every nonzero entry has a shift below Z and a nonzero coefficient.
