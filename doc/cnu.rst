Check-node unit
===============

bgn_cnu holds 16 identical check-node lanes (bgn_cnu_lane) that run in lockstep on shared framing. A lane computes the check node of the algorithm specification (sections Messages, Elementary check node and Check node) bit for bit. It takes one v2c message a cycle in edge order and returns one c2v message a cycle in reverse edge order, each beside the v2c message of the same edge. Neither side has a ready signal, so one message in and one out per lane per cycle is sustained whatever the mix of check degrees.

Every width, count and constant of the lane follows the message length NM (BGN_NM), and the merge length M = NM + NM/4 (BGN_MERGE_STEPS). The product has NM = 16 and M = 20, and the figures in this note are those values unless stated. The lane that is laid out has NM = 4 (see Reduced configuration).

Ports
-----

=============  ====  =====  ===========================================================
port           dir   width  description
=============  ====  =====  ===========================================================
clk            in    1      clock
rst_n          in    1      asynchronous reset, active low
cnu_flush      in    1      drops every check in flight, input of that cycle included
cnu_in_valid   in    1      one v2c message this cycle
cnu_in_first   in    1      first edge of a check
cnu_in_last    in    1      last edge of a check (never together with cnu_in_first)
cnu_in_msg     in    208    v2c in the check domain, entry e at [13e+12:13e] = {cost, symbol}
cnu_out_valid  out   1      one c2v message this cycle
cnu_out_first  out   1      first output of a check (edge dc-1)
cnu_out_last   out   1      last output of a check (edge 0)
cnu_out_c2v    out   208    compacted c2v, same layout
cnu_out_v2c    out   208    the input message of the same edge
=============  ====  =====  ===========================================================

bgn_cnu has the same control ports and carries lane l of every message bus at bits [208l+207:208l] of a 3,328-bit bus. Its parameter LANES (default 16) may be lowered for quick simulation builds only.

Input rules, all checked by the bound checker:

* A check has 2 to 36 edges. Its first edge carries cnu_in_first and its last carries cnu_in_last.
* Idle cycles may fall anywhere inside or between checks, and a check may start in the cycle after the previous one ended.
* Every input message is sorted by cost and its entry 0 has cost 0. The lane relies on this (see Elementary check node).

Output rules:

* The outputs of a check leave on consecutive cycles, in reverse edge order, framed by cnu_out_first and cnu_out_last.
* The first output of a check leaves exactly M + 4 cycles (24) after its last input, unless the previous check is still leaving. It then follows the last output of the previous check directly.
* Every c2v is sorted, has cost 0 at entry 0, and repeats a symbol only as the fill at cost 127.
* cnu_flush takes effect at the end of its cycle. An input in that cycle is dropped. An output in that cycle is still a correct output of a check from before the flush, and no later output belongs to such a check.

Structure
---------

A lane contains two rings of elementary check nodes (ECNs), the second of which holds both the backward and the merge ECNs, and two stores:

* The forward ring has NM slots. Each input edge k < dc-1 starts an operation in the next slot: F_0 = U_0 is passed through, and F_k = ECN(F_k-1, U_k, NM) reads its rows from the previous slot.
* The backward ring has M slots. Each slot holds a backward ECN of NM steps and a merge ECN of M steps with its compaction. The sequencer arms one slot a cycle with the edges of a complete check, last edge first.
* The message store keeps every v2c message until its edge is armed.
* The forward store keeps every forward message F_k until the merge of edge k+1 has read it.
* The output stage takes the compacted c2v of the slot whose merge ends and the v2c that the slot carried.

An ECN operation lasts NM or M cycles and each ring starts at most one a cycle, so the rings are as large as the operations are long. A slot is only reused after its consumers are done with its output rows.

Elementary check node
---------------------

bgn_cnu_ecn emits one entry a cycle. Its state is the step counter and the positions of the four bubbles: the columns of bubbles 0 and 1 and the rows of bubbles 2 and 3. A bubble at row or column NM is spent. In one cycle it reads the four candidate entries of P and Q, adds and saturates the costs, compares the four candidates, takes the lowest (ties to the lower bubble) and advances that bubble. This is the critical loop of the unit. Everything else is outside the loop.

Because operand costs are nondecreasing, step t never reads an entry of either operand beyond index t. Bubble 1 cannot win step 0, and bubbles 2 and 3 cannot win steps 0 and 1, so the ECN masks them there. Every other candidate then reads only entries that exist. This is what lets a chain ECN start one cycle after the ECN that produces its row operand, and a merge read its column operand while the forward ECN is still producing it.

Two pass modes reuse the same engine. In pass mode the operation emits entry t of P or of Q at step t. The forward ring uses it for F_0, the backward ring for B_dc-1 = U_dc-1, and the merge ring for c2v_dc-1 = F_dc-2 and c2v_0 = B_1, so every output goes through the same compaction.

Compaction runs one cycle behind the merge ECN. It keeps a 64-bit mask of the symbols seen and a count of up to NM kept entries. A kept entry is written at the count, and all later entries are written with the same symbol at cost 127, so the message is complete as soon as the last entry has been looked at.

Schedule
--------

Let a be the cycle in which the sequencer arms edge k. Everything for that edge then happens at a fixed offset from a. The table gives the full-size offsets. In general the backward ECN ends at a+NM+1, the merge at a+M+1 and the output leaves at a+M+3.

======  ====================================================================
cycle   work
======  ====================================================================
a       message store read of U_k. Forward store read of F_k-1, or the forward ring lookup
a+1     U_k into the backward slot, F_k-1 whole into the merge (store path). Both ECNs start
a+e     entry e of F_k-1 taken from the forward slot rows (ring path, e = 1..NM-1)
a+2     step 0 of the backward and merge ECNs
a+17    last step of the backward ECN
a+21    last step of the merge ECN, the slot's U_k is copied to the output stage
a+22    compaction of the last merge entry, output registers loaded
a+23    cnu_out_valid for edge k
======  ====================================================================

The edges of a check are armed on consecutive cycles, dc-1 first, so its outputs leave on consecutive cycles. The backward ECN of edge k and the merge of edge k both read rows of B_k+1 from the previous backward slot, which started one cycle earlier.

The first edge of a check is armed at the earliest one cycle after its last input (the message store is written from the input port in the input cycle, and reads it one cycle later). This gives the latency of M + 4 cycles. The sequencer arms the next check in the cycle after the previous check's edge 0, or as soon as the next check is complete if that is later. This is also how a check that follows a longer check is kept contiguous and in order: the checks form a queue in front of the sequencer, each one is armed as a block of dc consecutive cycles, and a check whose first edge is armed late has its outputs directly behind the previous check. The queue holds the address of the last edge of every complete check that is not yet armed. It has 32 entries and the checker asserts that it never overflows.

Forward ring timing. Forward operation k starts in the cycle after U_k is presented and reads F_k-1 from the previous slot, which started at least one cycle earlier. A forward slot is reused NM operations later, which is never earlier than NM - 1 cycles after its consumer started, so the consumer has read every row it needs.

Forward messages for the merges. The merge of edge k needs F_k-1 as its column operand. For recent edges F_k-1 is still being produced when the merge starts. The lane therefore looks up the forward slots at the arm:

* If a forward slot is running the operation of edge k-1, or ended it in the previous cycle, the merge takes entry e of that slot's rows in cycle a+e. By then the entry exists, and the slot cannot have overwritten it yet. Entry 0 is staged for one cycle to avoid writing the merge operand while the merge that last used the slot runs its final step.
* Otherwise F_k-1 has been written to the forward store, which happens in the cycle after the forward operation ends, and the merge reads it whole at the arm.

The v2c message of the edge is read at the arm into the backward slot, where it is the column operand of the backward ECN. The slot keeps it until the merge ends, and the output stage then carries it beside the c2v.

Stores
------

Both stores are bgn_ram_1r1w instances of 128 words of one message (13 NM bits), addressed by the edge counter of the input, modulo 128:

.. list-table::
   :header-rows: 1

   * - store
     - written
     - read
   * - message store
     - at the input, from the port
     - at the arm of the edge
   * - forward store
     - one cycle after the forward operation of edge k ends
     - at the arm of edge k+1, only when the forward ring no longer holds F_k

The addresses wrap by arrival, while a check is read in reverse order, so the address span in flight is larger than the number of live edges. With arrivals at one per cycle, the span between the newest input and the edge being armed is at most dc + 36 edges (72), because a check is armed at most 36 - dc cycles late. 128 words cover this with margin, and the checker keeps a live map of both stores and asserts that no input takes an address that is still to be read.

The rings hold the rest of the state in flops: per lane NM forward slots (column message, output rows and bubble state), M backward slots (the v2c, the backward rows, the merge column message, the compaction mask and rows), and the queue.

Flush and reset
---------------

cnu_flush clears the busy state of every ECN and slot, the queue, the sequencer, the output framing and the ring and address pointers in the same cycle, so the next cycle can start a new check. Store contents are not cleared, because nothing reads an address before it has been written again. rst_n clears the same state asynchronously. Message, row and store contents carry no reset.

Reduced configuration
---------------------

The lane does not route at full size, so it is also built with BGN_REDUCED_NM, which sets NM to 4 (BGN_NM_W 2) for the check-node lane only. The size header (bgn_size.vh) holds the message length as a macro, because the port widths depend on it, and bgn_defs.vh takes BGN_NM, BGN_NM_W and BGN_MERGE_STEPS from there. The full-size lane is the product and does not change. The rest of the instance keeps 16 entries in both configurations, so no top build holds the reduced lane.

=====================================  =================  ===============
item                                   full size          reduced
=====================================  =================  ===============
NM, M                                  16, 20             4, 5
forward slots, backward slots          16, 20             4, 5
cnu_in_msg, cnu_out_c2v, cnu_out_v2c   208 bits           52 bits
lane l on the buses of bgn_cnu         [208l+207:208l]    [52l+51:52l]
message and forward stores             128 x 208 each     128 x 52 each
last input to first output             24 cycles          9 cycles
=====================================  =================  ===============

The reduced lane is listed in ``rtl/cnu/cnu_reduced.f``. In CI, make lint reads bgn_cnu_lane and bgn_cnu from that list and make elab the lane. The unit testbench runs on it with make test-cnu-reduced, outside make test (see the test plan, Reduced configuration).

Synthesis
---------

``make synth-cnu`` synthesizes one lane (bgn_cnu_lane) with Yosys onto the ASAP7 RVT cells and times it with OpenSTA at 2,500 ps at the slow corner, with ideal clocks and the lane port budgets. The flow maps both stores onto fakeregfile_128x64 macros (four each). The table below is an earlier run, made before the port budgets with zero input and output delays. With the port budgets the lane has 215,729 cells and +500.7 ps, which is its registered outputs against their 600 ps share (make synth-cnu, see the unit synthesis note). The earlier figure of +200.7 ps was taken with 300 ps on the lane side of a registered port:

===========================  ==================================
figure                       bgn_cnu_lane
===========================  ==================================
cells                        207,610, of which 8 macros
flops                        28,735 (2,147 with reset)
standard-cell area           28,848 um2 (macros not included)
worst setup slack            +943.7 ps (path of 1,547 ps)
synthesis and timing time    1,410 s
===========================  ==================================

The worst path runs from the sequencer through the forward ring lookup and the row routing into the staged entry 0 of a merge operand. An early run of the unit flow with bgn_cnu_ecn (20 steps) as its top gave 1,050 ps for the ECN loop. No make target synthesizes the ECN alone, and that run was not repeated. The sixteen lanes of bgn_cnu are 16 times these figures plus the framing OR, so layout is run on one lane.

``make synth-cnu_reduced`` runs the same flow, port budgets included, on the reduced lane. The cell count falls faster than NM, and each store takes one fakeregfile_128x64 macro per 64 bits of its word:

====  =======  ======  ===============================================
NM    cells    macros  run
====  =======  ======  ===============================================
16    215,729  8       make synth-cnu
8     62,597   4       make synth-cnu_reduced with the size header set to 8
4     21,133   2       make synth-cnu_reduced
====  =======  ======  ===============================================

The lane at NM = 8 was tried and dropped, because it is above 60,000 cells, the largest unit that this machine lays out. The layout therefore uses NM = 4.

Verification status
-------------------

The unit testbench belongs to the EMS verification. The bound checker bgn_cnu_lane_chk (rtl/cnu/cnu_chk.f) asserts:

* the input framing, the degree range and that every input message is sorted with cost 0 at entry 0,
* that every output belongs to a complete check, carries the v2c of the expected edge in reverse order and the right framing, and that a check's outputs are contiguous,
* the latency rule,
* that the merge length lies in NM + 1 .. 2 NM, with a fatal error at time 0 otherwise,
* that every c2v is sorted, starts at cost 0 and is compacted,
* that at most one slot ends and at most one forward slot matches a cycle, the queue bound, and that no store address is reused early.

It also covers the three sources of the merge column message (running forward slot, forward slot that ended in the previous cycle, forward store). bgn_cnu_chk asserts that the sixteen lanes agree on the output framing.
