Soft engine
===========

The soft engine decodes one codeword at a time with the layered EMS schedule of the algorithm specification. It is made of the scheduler bgn_sch, the demapper bgn_llr and the sixteen check-node lanes of bgn_cnu, all behind the soft clock enable. bgn_sch owns the posterior memory, the compressed c2v store, the scoreboard and the syndrome tracker. It writes decisions into the soft output slots of bgn_dma, which runs the output pass, the CRC check and the DRAM writes under the output path's enable.

Job flow
--------

Soft jobs come from the command unit on one queue, in the order they became ready:

* A soft decode job enters once its three planes (hard, soft A, soft B) are in the page pool. Its descriptor carries the hard plane's page in the job's page field and the two soft planes in pages A and B.
* A fallback job enters when the output path ends a hard job on the fast path with a failure (no convergence, or convergence with a CRC mismatch) and CTRL.fallback was set when that job was dispatched to the fast path. Its page still holds the hard plane, because the command unit keeps a fast-path page until the output path has decided the job's outcome.

At dispatch the scheduler samples EMS_ITER, CTRL.early-stop-disable and the job's die table. A job that is erased, killed, or whose hard plane is already a codeword with early stop enabled, ends without the token and without touching any soft-engine SRAM. Every other job claims a soft slot, raises ``tok_req``, and starts once ``tok_gnt`` is high. The engine drops ``tok_req`` after the codeword's last posterior, c2v or decision write, and raises it for the next codeword only after ``tok_gnt`` has fallen.

The result goes to the output path. A converged decode is returned with status OK_SOFT, and the output path then checks the CRC, counts the flips against the hard plane and either writes the data (OK_SOFT) or completes UNCORRECTABLE with the CRC flag. A decode that does not converge is returned as REREAD for a fallback job and UNCORRECTABLE for a soft job. An erased hard plane is returned as ERASED and a killed job as ABORTED or TIMEOUT. A zero-iteration result takes its data from the hard plane in the page instead of a slot (the from-page bit). The output path releases the job's pages after its output pass, or at once when nothing is written.

Interfaces
----------

Soft job queue (command unit to bgn_sch), valid and ready:

==============  ====  ==========  =======================================================
signal          dir   width       description
==============  ====  ==========  =======================================================
cmd_sch_valid   out   1           a job is offered
sch_cmd_ready   in    1           the scheduler takes it
cmd_sch_job     out   60          soft job descriptor, fields BGN_SJOB_* of bgn_defs.vh
==============  ====  ==========  =======================================================

The descriptor is the internal job descriptor (tag, kind, code, die, address, hard page) followed by page A, page B, the zero flag (the hard plane's stream syndrome is zero) and the erased flag (the hard plane is erased). Kind is BGN_KIND_SOFT or BGN_KIND_FALLBACK.

Page reads. The page pool keeps every page in its own RAM, so clients that read different pages never meet. A read issued in cycle t returns data in cycle t + 1.

=====================  ====  ==========  ==================================================
signal                 dir   width       description
=====================  ====  ==========  ==================================================
sch_pg_rd_en           in    1           read one column of the job's planes
sch_pg_rd_pages        in    9           {page B, page A, hard page}
sch_pg_rd_col          in    6           block column
cmd_sch_pg_rd_data     out   3,456       {plane B, plane A, hard plane} column words
dma_pg_rd_en           in    1           output pass read of the hard plane
dma_pg_rd_page         in    3
dma_pg_rd_col          in    6
cmd_dma_pg_rd_data     out   1,152
=====================  ====  ==========  ==================================================

Soft slots (bgn_sch to bgn_dma). A slot holds the decisions of one codeword as 16 banks of 432 six-bit words. Symbol c of block column j is in bank c mod 16 at row 12 j + c / 16. Each bank has its own write enable, so a window that starts at any symbol is written in one cycle.

=====================  ====  ==========  ==================================================
signal                 dir   width       description
=====================  ====  ==========  ==================================================
sch_slot_wr_en         out   16          write enable per bank
sch_slot_wr_slot       out   1           slot
sch_slot_wr_addr       out   144         row per bank, bank b at [9b+8:9b]
sch_slot_wr_data       out   96          decision per bank, bank b at [6b+5:6b]
dma_soft_slot_free     in    2           slot is free
sch_soft_slot_claim    out   2           one-hot pulse, the slot is taken
sch_res_valid          out   1           result of one job
dma_sres_ready         in    1
sch_res_data           out   65          soft result, fields BGN_SRES_* of bgn_defs.vh
=====================  ====  ==========  ==================================================

Fast-path outcome (bgn_dma to the command unit). The output path reports the end of every fast-path job once its completion is queued or it is handed to the soft engine. ``cmd_fallback_mask`` has bit t set while tag t is a hard job dispatched with CTRL.fallback set.

=====================  ====  ==========  ==================================================
signal                 dir   width       description
=====================  ====  ==========  ==================================================
cmd_fallback_mask      in    32          per tag, fallback was enabled at dispatch
dma_fast_end_valid     out   1           a fast-path job has left the output path
dma_fast_end_tag       out   5
dma_fast_end_fallback  out   1           the job goes to the soft engine
dma_pg_free_mask       out   8           pages released after a soft output pass
=====================  ====  ==========  ==================================================

Check-node and demapper lanes. bgn_sch drives bgn_cnu and bgn_llr directly through their own ports (see the check-node unit and demapper notes). Lane l of the CNU always takes check 16 g + l of the current group g. The scheduler loads the demapper's table at dispatch with the job's die entries.

Token and power.

=====================  ====  ==========  ==================================================
signal                 dir   width       description
=====================  ====  ==========  ==================================================
sch_tok_req            out   1           drives ``tok_req``
tok_gnt                in    1
sch_idle               out   1           no job held, no result pending, no slot claimed
=====================  ====  ==========  ==================================================

Scheduler datapath units
------------------------

The variable-node arithmetic sits in two pipelines with fixed latencies and no backpressure, each handling the sixteen lanes of a slot in one cycle.

bgn_sch_v2c forms the v2c messages of a slot (algorithm specification, section Variable node, step 1) and multiplies their symbols by h. Its latency is SCH_V2C_LATENCY.

=================  ====  ==========  ==============================================================
port               dir   width       description
=================  ====  ==========  ==============================================================
v2c_in_valid       in    1
v2c_in_post        in    3,328       posterior entries, lane l at [208l+207:208l], variable domain
v2c_in_c2v         in    2,256       stored c2v of the edge, lane l at [141l+140:141l]
v2c_in_c2v_zero    in    1           the edge has no c2v yet, C_old is the all-zero message
v2c_in_coef        in    6           h of the edge
v2c_out_valid      out   1
v2c_out_msg        out   3,328       v2c in the check domain, sorted, entry 0 at cost 0
=================  ====  ==========  ==============================================================

The stored c2v layout is symbol k at [6k+5:6k] (k = 0..15) and increment e_k at [96+3(k-1)+2:96+3(k-1)] (k = 1..15).

bgn_sch_vnu divides the returned c2v by h, compresses it, and forms the new posterior and decision (steps 2 and 3). Its latency is SCH_VNU_LATENCY.

=================  ====  ==========  ==============================================================
port               dir   width       description
=================  ====  ==========  ==============================================================
vnu_in_valid       in    1
vnu_in_c2v         in    3,328       c2v from the CNU, check domain
vnu_in_v2c         in    3,328       v2c returned beside it, check domain
vnu_in_coef        in    6           h of the edge
vnu_out_valid      out   1
vnu_out_c2v        out   2,256       compressed c2v, variable domain, stored layout
vnu_out_post       out   3,328       new posterior entries
vnu_out_floor      out   112         new posterior floors, lane l at [7l+6:7l]
vnu_out_dec        out   96          decisions, lane l at [6l+5:6l]
=================  ====  ==========  ==============================================================

bgn_sch_syn keeps the syndromes of both layers (2 x 192 symbols) from the decision changes and tests them at layer boundaries.

=================  ====  ==========  ==============================================================
port               dir   width       description
=================  ====  ==========  ==============================================================
ssyn_clear         in    1           all syndromes to zero (codeword start, abort)
ssyn_z             in    8           circulant size of the codeword
ssyn_upd_valid     in    1           one window of decisions written
ssyn_upd_desc      in    30          column descriptor {layer 1 entry, layer 0 entry}
ssyn_upd_base      in    8           symbol index of lane 0 in the column; lane l is (base + l) mod Z
ssyn_upd_mask      in    16          live lanes
ssyn_upd_old       in    96          previous decisions, zero at a symbol's first write
ssyn_upd_new       in    96          new decisions
ssyn_upd_last      in    1           last update of a layer
ssyn_done_valid    out   1           SCH_SYN_LATENCY cycles after an update with ssyn_upd_last
ssyn_done_zero     out   1           both syndromes were zero after that update
=================  ====  ==========  ==============================================================

The test result covers exactly the updates up to and including the one marked last. Updates presented after it are applied but do not change that result. Because every symbol's first write uses a previous decision of zero, the syndromes equal H times the decisions once every symbol has been written, which is the case from the end of the first iteration.
