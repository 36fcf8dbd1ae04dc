Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. Each row below is a fault they could show with a concrete case, the fix now in the design, and the test or run that covers it. A row whose test is not built yet says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - One hard job followed by silence. Its decisions reached an output slot only during the next job's initialization pass, so it never completed, its page stayed held and the fast path never went idle. A 36-column job followed by an 8-column job could not carry its output either.
     - high
     - The output pass has an engine of its own and starts as soon as a decode ends. The next job's initialization pass runs beside the output sweep only when that job is already waiting. The fast path counts as idle only once its decisions are in a slot and its result has been handed to the output path.
     - Top-level directed tests single_job_idle (one job then silence) and wide_then_narrow (36-column and 8-column codes back to back), make test-top.
   * - 2
     - First-touch flags kept per column. Group 0's read of column j set the flag, so groups 1 to 11 read posterior memory that the codeword never wrote.
     - high
     - First touch is every read of column j in the first iteration's first layer that contains j.
     - Top-level soft test first_touch (make test-top-soft): a soft job first after reset, five soft codewords back to back on one code, and a soft job first after a reset in mid-decode, against the model.
   * - 3
     - An abort header for an active tag was dropped as a duplicate, and an abort for an idle tag was accepted as a job and took the tag.
     - high
     - An abort header is a command. It takes no tag check, tracker entry, page or completion.
     - Top-level directed test abort_stages (make test-top): abort at every stage and for an idle tag, each followed by a job on the same tag.
   * - 4
     - The soft token was held while the soft queue was not empty, so two instances with steady fallbacks never released it.
     - high
     - The token is taken per codeword and requested again only after the grant has fallen.
     - The arbiter model fails a request that rises again before the grant has fallen or falls before the grant. Top-level soft tests token_withheld and soft_timeout (make test-top-soft) withhold the grant with hard traffic running and time a job out while it waits.
   * - 5
     - The power arithmetic divided by 864 cycles per codeword while a never-idle source delivers one every 289 cycles, which leaves less than one EMS iteration per fallback.
     - medium
     - The power test's stream is one default codeword every 819 cycles (2.0 GB/s of 4,096-byte sectors), and the full command-rate figure is reported beside it. The output pass runs under the output path's own enable.
     - Top-level power test power_share (make perf-power): SOFT_CYCLES at one default codeword per 819 cycles with one fallback in 100, failing at 3% or more, and the same figure at the full command rate. output_share and output_enable_drop (make perf-power) check that the output pass runs under the output path's enable.
   * - 6
     - An abort of the next codeword while the previous one's write-backs were in flight cleared the whole soft engine, so the previous codeword was judged on stale syndromes.
     - high
     - Codewords never share the CNU lanes, and an abort clears only its own codeword's state.
     - Top-level soft test abort_overlap (make test-top-soft): the next codeword aborted up to 300 cycles before the previous one's last write, and the previous one aborted in its output pass while the next decodes, against the model.
   * - 7
     - Reset with read bursts and write data outstanding. Old read beats arrived as a new job's data and new W beats paired with old AW addresses.
     - high
     - ``rst_n`` is also the interface reset of the stream and AXI ports, and the far side drops in-flight transfers with it.
     - Top-level directed test reset_mid_traffic (make test-top): reset with write bursts outstanding, then new jobs against the model. Resets with read bursts outstanding in reset_encode (make test-top-encode), in random_reset (make test-top-random) and in the encoder unit test (make test-enc).
   * - 8
     - QREQn falls in the cycle a header is accepted. The accept logic saw an empty tracker and stopped the instance with a live tag.
     - high
     - The command port closes at the next header boundary and the accept is decided a cycle later on registered state, denied if a header was taken or TVALID is high.
     - Bound checker of the power unit and the top-level directed test qchannel_header (make test-top), which lets QREQn fall with a header offered. SymbiYosys proves the accept rule on the power unit (make prove).
   * - 9
     - User data is the 4,096-byte sector, so 250 MB/s needs 6,553 cycles per codeword, and an exposed layer turnaround gives 6,860.
     - high
     - Budgets use 4,096 bytes. A per-(column, group) scoreboard, alternating column direction and a default code whose first two groups of each layer do not depend on the last groups of the previous layer hide the turnaround.
     - Model test test_code checks the default code's turnaround rule (make test-model). Soft throughput test perf_soft (make perf-soft) fails above 6,553 cycles per codeword.
   * - 10
     - Column-parity banking on a degree-31 layer gives 32 accesses in 31 cycles to one half, so the write backlog grows without bound.
     - medium
     - The posterior and c2v memories are built on the two-port RAM wrapper (one read and one write port per bank), so a read and a write of one bank never compete and no padding, paired stalls or write buffer are needed. The cost is a larger macro count than the one-port split, which is listed as a known issue.
     - Soft throughput at one edge a cycle in perf_soft (make perf-soft) and in the scheduler test throughput (make test-sch), and soft decodes on odd codes of odd layer degree in soft_odd_codes (make test-top-soft) and odd_codes (make test-sch).
   * - 11
     - c2v messages were stored with all 16 entries per edge (2.74 Mbit), not in the required compressed form.
     - medium
     - Per-check records whose messages are each stored as 16 symbols and 15 saturating cost increments of ``BGN_INC_W`` bits (4 bits, 156 bits a message). A repeated symbol (the compaction fill) gets a zero increment. The model uses the same format bit for bit.
     - Model test test_ems_check, compression round trips (make test-model). The variable-node unit test (make test-sch-vnu) checks the compressor against the model, and test-sch and test-top-soft compare every soft decode with the model. The width study (make widths) runs outside CI and make regress.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 12
     - With a lower staircase the last parity column has weight 1. Any two symbols of a layer 0 check that cancel each other, plus the two private p1 symbols of their layer 1 checks, form a 4-symbol codeword, whatever the coefficients, and the default code has millions of them.
     - high
     - The parity block may be full (all four entries nonzero), solved by rotate, scale and add steps, with an invertibility check in the loader. The default code uses the full form, so every column has weight 2 and the code has 12,288 edges.
     - Model tests test_code (the default code's structure) and test_encode (encoding in both forms), make test-model, and the galois checks (make test-galois and make test-galois-enc).
   * - 13
     - An aborted or timed-out encode job leaves read data outstanding on the shared read ID. The next encode job takes it as its own sector, and the aborted frame has no TLAST.
     - high
     - An aborted or timed-out encode job that has issued reads accepts all its outstanding read data, sends a full-length frame marked bad, and only then completes and lets the next encode job's frame start. A job stopped before its first read completes without a frame.
     - Rule in the interface specification (Encoder stream). Encoder unit test with aborts and timeouts before and after reads (make test-enc), encode jobs aborted at random in random_traffic (make test-top-random), and jobs stopped while their read address is held off in encode_stop_queued, encode_abort_taken_in and encode_timeout_taken_in (make test-top-encode).
   * - 14
     - The next layer's decision writes reach the output slot before the early-stop test of the previous layer returns, so a good codeword can fail its CRC, or a wrong one can pass with a nonzero syndrome.
     - high
     - The stop test sees the decisions exactly at the layer boundary, and decisions of a later layer never reach the output.
     - Rule in the algorithm specification (Layered schedule). Top-level soft test early_stop_layer0 (make test-top-soft) on a stored case where layer 1 would change a decision after layer 0 ends on the codeword.
   * - 15
     - The loader accepted only multiples of 16 for Z, 11 of the 161 sizes the requirements allow, and the soft engine's banking could not serve a wrapping window of any other size.
     - medium
     - Every Z from 32 to 192 is legal. The fast path, the command unit and the output path handle any Z. The soft engine masks the unused lanes of the last group, keeps row 0 of every posterior bank apart so that a wrapping window is read and written in one slot, takes two slot writes for such a window in the soft slots, and tracks three source groups in its scoreboard.
     - Top-level directed test odd_z (make test-top), and soft decodes on Z = 100 and Z = 37 with 4 to 36 columns in soft_odd_codes (make test-top-soft).

Review of the register unit and the tag tracker
-----------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 16
     - The layout of bgn_reg missed setup by 19.6 ps on a path from ``reg_psel``, behind about 260 ps of hold buffers, through the completion of a table write into the read enable of a client copy of the code table. The access completed on PSEL and PENABLE as well as on the response register, and the row of a table write took its code through a select on PSEL.
     - medium
     - An access completes on its response register alone, which an APB4 master raises only in an access phase, and a table write takes its code from the access register. The host copy no longer has a collision buffer, since the bus never reads and writes it in one cycle.
     - Bound assertion a_response_in_access of bgn_reg and a_no_collision of the host copy in every top-level test. make synth-reg lists the input ports that reach a macro pin, and no APB input reaches a client copy or a write pin. The unit was laid out again after the fix and routed with no DRC violation and positive setup and hold slack at both corners (unit synthesis note, Runs under the port clock). It has not been laid out since the VERSION register was added.
   * - 17
     - A counter holding 5 is cleared by a write (setup phase in cycle 0, access in cycle 1), and a read of the same counter with its setup phase in cycle 2 returned 5, because the clear reaches the counter one stage late.
     - medium
     - A read of the counter that is being cleared in that stage returns zero.
     - Top-level directed test clear_then_read (make test-top), with back-to-back transfers of the APB master.
   * - 18
     - Two aborts of an encode job whose last beat was already offered raised ABORT_IGN by 1 instead of 2, because an abort of a tag that was already marked counted as a hit.
     - medium
     - An abort of a marked tag is ignored and counted, and when an abort header and an APB abort of one open tag meet in one cycle, the header marks it and the APB abort is counted.
     - Top-level tests abort_twice (make test-top) and encode_abort_twice (make test-top-encode), the checker's a_ignored_count and a_marked_abort_ignored in every top-level test, and the tracker proof (make prove).

Read engine review
------------------

A later review of the read engine of bgn_dma under a faulty AXI4 slave found two more faults.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 19
     - One 6-beat burst per job, bursts A and B outstanding. The slave sends A as 7 beats with RLAST on the seventh only. The sixth beat ends A in error, the seventh starts B early and B is filled with error beats. B's own beats then arrive after C's AR handshake and are taken as C's data, with RLAST on C's counted last beat, so C's job completes OK_ENCODE with the sector of B's job.
     - high
     - An RLAST out of place (early, or missing on beat ARLEN + 1) starts a resync. Every beat taken in it is an error, no request is taken, the outstanding bursts end on their count, and the rest of a request in progress is filled with error beats without being read. The engine counts the RLASTs it is owed (AR handshakes less RLAST beats of RID 0, never below zero), and the resync ends only when that count is zero, nothing is outstanding or on AR and RVALID is low. B's own beats are then dropped however long the slave pauses before them. A slave that never sends an owed RLAST holds reads off until reset, and the encode jobs waiting to read end by their cycle limit.
     - Rule in the interface specification (AXI4 responses). Encoder unit test (make test-enc) with bursts one beat long followed by a pause of 20 to 200 cycles, bursts one beat short, addresses loaded in the cycle of the misplaced beat, and a burst without RLAST followed by time-outs and a reset. Bound checker bgn_dma_rd_chk (a_misplaced_error, a_resync_error, a_beat_clean, a_resync_no_ar, a_resync_no_req, a_owed_count, a_owed_open) in make test-enc and every top-level test. Top-level tests rlast_early, rlast_missing, rlast_overrun and rlast_overrun_pause (make test-top-stress), with bursts one beat short, without RLAST and one beat long, the last followed by pauses of 20, 80 and 200 cycles.
   * - 20
     - A stray R beat arrives while no read burst is outstanding and the read data buffer is full behind a stalled encoder. RREADY stays low until the next AR handshake, and the beat is then taken as that burst's first beat.
     - medium
     - RREADY is high whenever no read burst is outstanding, whatever the buffer holds, and such a beat is never written into it. This holds too while a resync fills a skipped burst, which is never outstanding, and the RLAST of such a beat still counts against the RLASTs owed.
     - Rule in the interface specification (AXI4 responses). Bound checker bgn_dma_rd_chk (a_stray_taken, a_r_taken, a_owed_count). The extra beats of long bursts in make test-enc are dropped when no burst is outstanding, but the testbench does not record whether the buffer was full then. Top-level test stray_r_while_stalled (make test-top-stress), which offers the beat behind a full buffer with the encoder stream held.

Release review
--------------

A reading of the command unit's soft-queue pick against the ordering rules, before the release, found one more fault.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 21
     - Fallback F1 is handed to the soft queue in the cycle in which soft word S on a lower page turns ready, and fallback F2, on a page below F1's, is handed over in the next cycle. One page enters the queue per cycle and the pick took the lowest page number, so the queue took S, F2 and F1, and F2 completed before F1 against the fallback order of the interface specification (Completion stream).
     - medium
     - The waiting pages keep their age order (each page holds the set of pages that turned ready before it, and pages that turn ready in one cycle are ordered by page number), and the oldest waiting page enters the queue first.
     - Top-level soft test fallback_order (make test-top-soft), which sweeps the soft word's last beat around the first hand-over with two and three fallbacks on pages out of header order and in order, and fails on the tree before the fix with the scoreboard's order check. Mutant M60, which drops the waiting pages from a new page's older set, is killed by it.
