Test plan
=========

Top-level testbench
-------------------

The top-level tests drive ``bgn_top`` with its bound checkers (the lists ``rtl/bgn_top.f`` and ``rtl/bgn_top_chk.f``) under Verilator, with assertions on and random initial state (built with ``--x-assign unique --x-initial unique``, run with ``+verilator+rand+reset+2``). The testbench is plain C++ in ``dv/top``: a cycle loop samples every port just before the rising edge, settles the handshakes, and drives new inputs after the edge. Every input that carries no valid transfer is driven with random data.

Before the first sampled edge the testbench gives one clock edge in reset with assertions off. A flop behind the synchronized reset that starts at a random value sees no falling edge of that reset in simulation and clears only at a clock edge, so until then the RAM checkers would see random enables. Every later reset is checked in full.

Bus models
~~~~~~~~~~

============================  ===============================================================================
model                         behaviour and checks
============================  ===============================================================================
flash sequencer               Builds command frames from jobs (header fields per the interface specification, planes LSB first, 128 bits a beat). Full rate or with random gaps. Channel errors at a raw bit error rate or at exact bit positions, erased pages, malformed frames, random values in the ignored header bits.
DRAM buffer                   AXI4 slave over a sparse byte memory. Random AWREADY, WREADY and ARREADY, B and R latency up to a few hundred cycles, SLVERR or DECERR on a chosen burst. Accepts W data ahead of its address. Checks IDs, INCR, 32-byte size, at most 16 beats, no 512-byte crossing, WLAST position, stable payload while waiting, and at most 16 bursts outstanding per direction. With the plusarg ``+axi_stray=<per mille>`` (0 by default) it also sends stray responses, which no compliant slave sends: a B beat while it holds no write burst and one to four R beats while it holds no read burst, a quarter of them SLVERR or DECERR. AWREADY and WREADY (ARREADY for R) stay low until the stray is taken, so that it cannot pass for the response of a later burst. For the RLAST tests it sends a chosen read burst one beat short with RLAST on its last beat, with RLAST low throughout, or with one beat more whose RLAST alone is set, sends such a burst without gaps and can then pause before the next one, and offers a single stray R beat that leaves ARREADY alone. From the ports it keeps the read engine's beat count and its count of owed RLASTs as the interface specification defines them (a burst ends after ARLEN + 1 beats, or after an early RLAST once RREADY is high again, and every AR handshake owes an RLAST of RID 0), and with them every RLAST out of place and the resync that follows. The ports do not show whether the rest of a request is still being filled, so the model keeps the earliest cycle at which a resync can end: no RLAST owed, no burst owed, ARVALID and RVALID low. It fails the test if more than 16 RLASTs are owed.
APB master                    APB4 transfers with random idle cycles between them, or two back to back with the second setup phase in the cycle after the first completes. Checks PSLVERR against the expected outcome. The wait states of a register access of the environment must be those of the register specification, except for CODE_CTRL writes: a code load may take at most 512 and clear_race checks the clear.
completion sink               Random or stalled TREADY. Checks that TVALID and TDATA hold while waiting.
encoder sink                  Random TREADY. Collects frames, checks the TUSER tag is constant within a frame and compares the bitstream with the model's encoder.
power-budget arbiter          Four-phase token with random grant and release delays, or a withheld grant. Checks that a request is held until granted and raised again only after the grant falls.
Q-channel controller          Drives QREQn and checks the four-phase AMBA rules: QACCEPTn and QDENY never together, each moves only in the allowed direction of QREQn, and command TREADY stays low while stopped.
============================  ===============================================================================

Scoreboard
~~~~~~~~~~

Expected results come from the reference model (``bgn::decode_job`` and ``bgn::encode``) run on the exact planes that the sequencer sends, with the register values the test has written. The scoreboard works per tag:

- Every header is classified at its acceptance edge, in the order of the interface specification: abort command, duplicate (no completion allowed), or accepted job. Accepted jobs with a bad opcode, a code that is not VALID or a wrong beat count must complete with that error on the parser path.
- Each completion must belong to an active tag and is compared field by field (status, path, CRC flag, iterations, both flip counts, reserved bits zero) with the model. ABORTED is allowed only after an abort reached the active tag, and TIMEOUT only with a cycle limit and no earlier than the limit.
- Every DRAM write must fall inside the buffer of an active job whose model outcome writes data, and every byte must equal the model's data. An OK completion needs all D bytes written and every write response returned. Other statuses must leave DRAM untouched, except ABORTED and TIMEOUT after writes started and DMA_ERROR.
- A burst answered with SLVERR or DECERR makes the job's expected status DMA_ERROR.
- So does an RLAST out of place for every encode job whose first read address has been offered and whose bursts have not all ended at that beat, which covers a burst outstanding or on AR and a request taken or in progress. In the resync that follows, every job with an address on AR fails as well. A job whose first read address is offered after the resync is read normally and must complete OK_ENCODE. Every frame that is not marked bad must equal the model's codeword for the job's own sector.
- Completions on one path must leave in the order their headers were accepted. On the soft path this holds among soft jobs and among fallbacks separately, since a fallback joins the soft queue only when its fast decode has failed.
- Statistics counters are read back at the end of every test and compared with the completions seen. ABORT_IGN must be at least the aborts that changed nothing by the completions (every abort of an idle tag, every abort of a job that did not complete ABORTED, and all but one of an ABORTED job's aborts) and at most that count plus the aborts and timeouts whose effect depends on their timing. The main program repeats the check after the test body unless the test ends in reset or with the Q-channel stopped, or sets ``final_statistics`` off because it loses counts on purpose.
- SOFT_CYCLES is bounded by the token handshake. It must be at least the number of cycles in which ``tok_req`` or ``tok_gnt`` is high, less two per request and two more for the register stage at the start of a request. It must be at most the cycles in which either is high or a loaded job bound for the soft engine is active, plus 64 per grant, 64 per soft-path completion and 64 once (the idle delay and the jobs that end without the token). A write to the counter restarts both bounds. Without the soft engine it must read zero.
- Every cycle after reset, QACTIVE must be high in a cycle with ``s_cmd_tvalid`` or ``s_apb_psel`` high and once a job has been active or a header offered for two cycles, and with only the CPL interrupt enabled ``irq`` must equal ``m_cpl_tvalid`` once that has held two cycles.
- While reset is low and at E0 and E1 no port may accept or offer a transfer, and ``s_apb_pready``, ``s_cmd_tready``, ``m_axi_bready`` and ``m_axi_rready`` must also be low at E2, the last two high at E3. ``qaccept_n`` and ``qdeny`` must be low while reset is low and at E0 to E2.

Budgets and control bits are sampled at dispatch, which the ports do not show, so the testbench waits for the instance to drain before it writes one. Only budget_change, budget_live, ems_budget_live and table_rewrite write during a decode, on purpose.

A watchdog fails a test when jobs are active and no completion has been accepted for 100,000 cycles (20,000 in the two throughput tests). The longest legal gap is a soft decode at 16 iterations behind a full queue, well below that. Each test also has a cap of 20 million cycles. A failed bound assertion, an unknown test name or a crash fails the make target.

Tests
-----

The binary takes ``+test=<name>`` and ``+seed=<name>``, and ``+list=<group>`` prints the test and seed entries of a group. The testbench registers 87 tests with 93 entries: 36 directed, 2 random, 23 soft, 7 encode, 10 power and 7 stress tests, and one throughput test each in perf and perf_soft. Each group runs one process per test and seed, and the make target fails when any of them fails. Logs go to ``build/<target>/``.

.. list-table::
   :header-rows: 1
   :widths: 18 10 58 14

   * - target
     - group
     - what it checks
     - status
   * - ``make test-top``
     - directed
     - the directed tests below, every port at full rate unless stated
     - built
   * - ``make test-top-random``
     - random
     - random traffic on fixed seeds with backpressure and latency on every port, malformed frames, duplicates, aborts, DMA errors, budget changes while drained, and resets in mid-traffic
     - built
   * - ``make perf-fast``
     - perf
     - perf_fast (``seed_full_stream``): default code, early stop disabled (16 iterations every codeword), command source never idle, DRAM at random latency. It prints cycles per codeword and GB/s of 4,096-byte sectors at 400 MHz and fails above 819 cycles per codeword.
     - built
   * - ``make test-top-soft``
     - soft
     - the soft tests below: every soft and fallback outcome on the default code and on odd codes, first touch, aborts, timeout, withheld token, the layer 0 stop case, demapper ties, and random traffic with soft jobs
     - built
   * - ``make perf-soft``
     - perf_soft
     - perf_soft (``seed_soft_stream``): soft jobs on the default code, early stop disabled (8 iterations every codeword), command source never idle, DRAM at random latency, token granted at once. It prints cycles per codeword and MB/s of 4,096-byte sectors at 400 MHz and fails above 6,553 cycles per codeword.
     - built
   * - ``make test-top-encode``
     - encode
     - the encode tests below: encoder stream against the model, a read error marks the frame bad, loopback of encoded words through the fast path, reset with reads outstanding, encode jobs stopped before and after their first read
     - built
   * - ``make perf-power``
     - power
     - the power tests below: the idle drop of every clock enable, every enable off while stopped, and SOFT_CYCLES at one default codeword per 819 cycles with one fallback in 100, failing at 3% or more, with the same figure at the full command rate
     - built
   * - ``make test-top-stress``
     - stress
     - the stress tests below: an abort storm from both sources against the exact ABORT_IGN count, stray AXI responses in mixed traffic, read bursts with RLAST early, missing and one beat late, and a stray R beat on a full read buffer
     - built

The bound assertion that no one-port macro of the soft engine sees two accesses in a cycle and that its write buffer never overflows belongs to the scheduler's checker, and the soft group runs with it bound.

Every group above is in ``make test``. The long random seeds named in ``TOP_REGRESS`` run only in ``make regress`` (see CI and regression below).

The test:seed entries of ``TOP_KNOWN`` in ``dv/top/top.mk`` are known failures. A failure of one is printed as ``KNOWN ISSUE`` and does not fail its target, and a pass does fail it, so that the entry is removed together with its fix. The list is empty.

Directed tests
~~~~~~~~~~~~~~

=====================  ============================  ===========================================================================================
test                   seed                          checks
=====================  ============================  ===========================================================================================
registers              seed_register_walk            reset values, ID and the read-only VERSION register (0x0028, 0x00010000 for release 1.0), LLR and code table reset contents, refused accesses (writes to ID, VERSION and STATUS, unmapped addresses such as 0x002A and 0x002C, unaligned, partial strobe, illegal budgets) with zero read data, VERSION unchanged after its refused writes, bits outside fields ignored, LLR write of -32. Static assertions check at compile time that the software register header (``sw/bgn_regs.h``) gives the testbench's offsets of ID, VERSION, IRQ_ENABLE and STATUS, the ID and VERSION values and the VERSION major and minor fields
code_loader            seed_loader_rules             every loader reason 1 to 9 against the model, IRQ LOAD and its W1C, entries past Nb ignored, legal codes decode
clean_codeword         seed_quiet_channel            a codeword finishes OK_FAST in zero iterations, and in 16 with early stop disabled
correctable            seed_light_errors             words at 1 to 16 bit errors on average decode as the model says, and at least three of them need iterations
uncorrectable          seed_heavy_errors             no convergence gives REREAD with no data written, fallback off
erased_page            seed_erased_page              all-ones page and a page at the threshold complete ERASED, a page above it does not
crc_mismatch           seed_wrong_codeword           a codeword of a corrupted sector re-encoded with its old CRC converges and completes UNCORRECTABLE with the CRC flag
malformed_headers      seed_bad_frames               bad opcodes with and without data, an invalid code with and without data, a frame one beat too long, TLAST on the header, early and missing TLAST, then malformed frames each followed by a good job
abort_stages           seed_abort_walk               abort while loading (APB), queued, in the fast decoder, in the output pass with AW held off, after the first write, with the completion already queued (ignored), and of idle tags, each followed by a job on the same tag
duplicate_tag          seed_duplicate                a header for an active tag is dropped with its data, IRQ DUP and its W1C, the tag works after its completion, and a header offered from the cycle after a completion is accepted as a new job
timeout                seed_cycle_limit              TIMEOUT while loading and in the decoder, within the sweep bound plus 200 cycles, and no timeout below the limit
code_reload            seed_code_in_use              clearing VALID, CODE_GEOM and entry writes refused while a job on the code is active, writing 1 to a VALID code accepted with CODE_CTRL unchanged (active and idle), the code decodes again, clearing accepted once idle and VALID reads 0, CODE_ERROR for a cleared code, a new code at the same index decodes
clear_race             seed_clear_header_race        a header for a code walked from before a clear's setup phase to past its wait state: the clear takes one wait state and is refused exactly when the header comes no later than the wait state, and the header completes CODE_ERROR from the wait state on
budget_change          seed_budget_step              an HDD_ITER write during a decode leaves it at 16 iterations and the next job runs 3
single_job_idle        seed_one_then_silence         one hard job then silence completes, QACTIVE falls, the Q-channel accepts, a header offered while stopped waits, and work resumes
wide_then_narrow       seed_wide_narrow              36-column and 8-column codes alternate back to back in both orders
odd_z                  seed_odd_circulants           Z of 33, 47, 100, 161, 191, 32 and 150 with both parity forms
reset_mid_traffic      seed_reset_writes             reset with write bursts outstanding and a frame half sent, a header offered through reset accepted exactly at E3, an APB access with its setup phase at E1 completing exactly at E3, clean traffic after
qchannel_header        seed_qchannel_close           QREQn during a frame closes the port at the header boundary and is denied with a header waiting, QREQn falling as a header is offered is denied, an idle request is accepted
irq                    seed_irq_bits                 irq level follows the CPL bit and the enables, CPL is not cleared by a write, W1C of DUP and ABORT
statistics             seed_counters                 every counter after a mix of outcomes, and cleared by a write
clear_then_read        seed_no_idle_cycle            each counter above zero (CPL OK_FAST, FAST_ITER, FLIP01, FLIP10, DUP_TAG and ABORT_IGN at 5) reads zero in a read whose setup phase follows its clearing write with no idle cycle, and the next counter read the same way right after a clear of the one before keeps its count
dma_error              seed_bad_responses            SLVERR and DECERR each give DMA_ERROR, the next job is unaffected
timeout_stages         seed_limit_walk               TIMEOUT in the fast path's output pass (a clean word timed to its first write burst, sent again with the limit two edges later, WREADY 3%), an encode job timed out while it waits behind a slow one and one while reading (read data 10%, latency up to 300)
parity_loop_orders     seed_loop_orders              28 full-parity codes loaded over APB into the eight indices in turn, a VALID index cleared first, at Z = 32, 63, 96, 126, 150, 189 and 192 and Nb of 3 to 12. The sum of (s_B - s_E) mod Z and (s_C - s_A) mod Z falls below Z, at exactly Z (d = 0), above Z and at 256 or more, and g is of order 1, 3, 7, 9, 21 or 63, set through h_B. At 256 or more, d is drawn so that the sum cut to 8 bits would give the other verdict unless g = 1. The test checks each code's d, L and order of g against the model, and CODE_CTRL must give the model's reason, 9 exactly when the order of g divides L. Every sum class must hold an accepted code and a refused one, with g != 1 except at d = 0 where L is 1. An encode job and a fast decode then run against the model on the accepted codes at Z = 63, 150 and 192 whose sums wrapped past Z, the last two past 255
qchannel_races         seed_qreq_offsets             QREQn falling 3, 2 and 1 cycles before the cycle a header is first offered, in that cycle (twice), and 1, 2, 3, 8 and 300 cycles after it. Every answer is judged against the ports: an accept needs no header taken in the closing cycle or offered while waiting, no active tag, no open AXI transfer, no queued completion and no token, a deny needs a header taken in the closing cycle or TVALID high while it waits, and no header is taken after the closing cycle. The request in the cycle of the offer must be denied and the one 300 cycles after it accepted, and a header offered after an accept waits for the return to run. Then a request with a completion stalled at the port is answered only once it leaves, and one with only write responses outstanding is accepted after they return
reset_ports            seed_reset_first_access       resets while a frame loads, while the fast path decodes, with write bursts open and their responses held back, with a completion waiting at the port, while stopped by the Q-channel and while a deny is held. After each, an APB access with its setup phase at E1 ends at E3, either a header offered through the reset is accepted at E3 and completes CODE_ERROR or, with QREQn held low through the release, QACCEPTn, QDENY and ``s_cmd_tready`` stay low after E3 and STATUS[16] reads 1, and the registers, codes, statistics and STATUS read their reset values. ``tok_req`` stays low in reset, and clean traffic follows
stopped_clock_header   seed_header_on_stopped_clock  an idle instance is stopped, and with clk held low an encode header and then a hard header is offered. Without a clock edge QACTIVE must be high at the start of the stop and again after 100 clock periods of held clock, while QACCEPTn stays low, QDENY, ``s_cmd_tready`` and every enable stay low. Once clk runs again the header waits for QREQn to rise, and the job completes as the model gives
stopped_clock_apb      seed_apb_on_stopped_clock     the same with an APB setup phase driven while clk is held low, a read of ID and then a write of CYCLE_LIMIT. QACTIVE must be high without a clock edge at the start of the stop and after 100 periods. Once clk runs the access must complete with the wait states of the register specification, the read must return the ID and the write must read back
reset_while_stopped    seed_reset_in_stop            three resets of an idle instance in Q_STOPPED, rst_n low for three edges with QREQn low, then QREQn held low for 5 edges past E2 and twice for 20 to 300. QACCEPTn and QDENY must be low at the fall of rst_n and at every edge until QREQn rises, ``s_cmd_tready`` low and every enable off from E3, and an encode header offered from E1 must wait. QACCEPTn must be high after the first edge that samples QREQn high, the header then completes CODE_ERROR and the registers read their reset values
reset_accept_low       seed_reset_in_run             resets with QREQn high on an idle instance, with write bursts open and a frame loading, with read bursts open and an encoder frame half sent, and after a return from Q_STOPPED, each with rst_n low for three to five edges. QACCEPTn must fall with rst_n, stay low to E2 and be high at E3, and QACTIVE must be high at E1 with an APB setup phase on the pins. A header offered from inside the reset must be accepted exactly at E3 and complete CODE_ERROR, and an APB read of ID set up at E1 must end at E3 with its value. The E2 and E3 rules of ``s_cmd_tready``, ``m_axi_bready`` and ``m_axi_rready`` are checked at every reset of every test
statistics_clear       seed_clear_on_count           a completion held at the port is released for one edge, from two edges before to two after the edge at which an APB clear of CPL[OK_FAST], FAST_ITER, FLIP01 or FLIP10 completes. The counter must hold the job's count only when it lands after the clear's edge, and every other counter keeps its count
budget_live            seed_budget_in_traffic        with early stop disabled, HDD_ITER written to 5, 12, 1 and 16 while the first of three hard jobs decodes and the second loads, after refused writes of 0 and 17. The running job keeps the old budget and the two dispatched after the write run the new one
=====================  ============================  ===========================================================================================

The other three tests of the directed group (completion_races, stop_at_last_beat and abort_twice) are described with the cover closure tests.

Encode tests
~~~~~~~~~~~~

=====================  ============================  ===========================================================================================
test                   seed                          checks
=====================  ============================  ===========================================================================================
encode                 seed_encode_stream            three encode jobs on the default code and two on a seven-column code at Z = 37 with full parity, one more on the default code with a read error, an encode header with data and one on an invalid code, with the encoder stream ready half the time, ARREADY at 50% and R latency up to 150. Every good frame must equal the model's codeword bit for bit, the read error must end DMA_ERROR and the two bad headers LENGTH_ERROR and CODE_ERROR, and every encoded word is then sent back as a hard job and checked against the model
reset_encode           seed_reset_reads              a reset with read bursts outstanding and a frame on the encoder stream (R latency up to 200, encoder stream ready 30%), then one with read bursts outstanding, each with the first-access checks of reset_ports, then encode jobs and a hard job against the model
=====================  ============================  ===========================================================================================

The other five tests of the encode group (encode_stop_queued, encode_stop_late, encode_abort_taken_in, encode_timeout_taken_in and encode_abort_twice) are described with the cover closure tests.

Soft tests
~~~~~~~~~~

Every soft test checks each completion against the model field by field, like the other groups. Words aimed at an outcome are drawn until the model gives that outcome, and a test fails when a listed outcome never completes, so a mis-set channel cannot pass unnoticed. Soft jobs use a graded die table (levels 24, 12, 6 and 2 for each sign, hard-input entries 10 and -10) unless stated.

=====================  ==============================  ===========================================================================================
test                   seed                            checks
=====================  ==============================  ===========================================================================================
soft_decode            seed_soft_reads                 soft jobs on the default code with every outcome: OK_SOFT in zero and in several iterations, no convergence, convergence to a wrong codeword (UNCORRECTABLE with the CRC flag), a wrong codeword read clean (zero iterations), erased, plus words at random error rates, all back to back; a soft header on an invalid code and a soft frame of one plane. Jobs that end without decoding (clean, erased, and a wrong codeword read clean as a soft job and as a hard job) must never raise ``tok_req``
fallback               seed_fast_fails                 hard jobs with every fallback outcome (OK_FAST, OK_SOFT after the fast path fails, REREAD on the soft path, a wrong codeword ending at once on the soft path, erased), fallback disabled, and both budgets run out with early stop disabled
soft_odd_codes         seed_odd_soft                   soft and fallback outcomes on Z = 100 with 4 and 36 columns and Z = 37 with 5 and 36 columns
first_touch            seed_first_touch                a soft job as the first job after reset, five soft codewords back to back on one code, a reset in the middle of a soft decode followed by a soft job first on a Z = 100 code, and codes alternating
soft_abort             seed_abort_mid_layer            six aborts (header and APB) at random points of a 16-iteration decode, each followed by a soft job on Z = 40 or Z = 100 and one on the default code
abort_overlap          seed_abort_overlap              at two iterations a codeword, the next aborted 300 to 0 cycles before the previous one's token request falls, and a third; then the previous aborted 0 to 60 cycles after its token request falls with AWREADY at 10%, while the next decodes
soft_timeout           seed_soft_limit                 TIMEOUT at a quarter, half and three quarters of a 16-iteration decode, then clean jobs on the default code and Z = 100; TIMEOUT while the token request waits for a withheld grant, then a soft job
token_withheld         seed_no_budget                  a fallback and a soft job wait 60,000 cycles for a withheld grant while at least 40 hard jobs complete; neither completes early and the request stays high, then both complete
early_stop_layer0      seed_layer_boundary             the stored case (``dv/tests/cases/early_stop_layer0.txt``) where layer 0 of iteration 3 ends on the codeword and layer 1 would change a decision, alone, behind another soft job and as a hard job
early_stop_each_layer  seed_stop_walk, seed_stop_mix   soft jobs and fallbacks at EMS_ITER 16 whose decodes stop at many layer boundaries (layer n ends in iteration n / 2 + 1), layers 1 to 11 on the default code and 1 to 31 on an eight-column code at Z = 100, in batches of two or three back to back. Each word is drawn until the model stops it at a layer that has at most one word more than the fewest. Each batch has one of: an APB abort, an abort header or a cycle limit aimed at one of the last three layer boundaries of its first word, a Q-channel request once every frame is in (answered after the decodes) or while the next frame is offered, or nothing. A kill that acts while its word holds the token must end the word ABORTED or TIMEOUT on the soft path, and a request made once every frame is in must be accepted, because neither cause of a deny can occur. The spread of stop layers and the kills that land are cover points (``layer_stop``)
demap_ties             seed_tied_levels                a table of two magnitudes (12 and 6) that ties at least half of the demapped vectors at the 16th and 17th entries, so the lower symbol value decides; soft jobs with it, and fallbacks on the default table, where every vector ties
table_rewrite          seed_table_after_dispatch       a soft job that the graded table decodes waits for its grant while the die table is rewritten with every sign inverted; it must still decode with the table of its dispatch, and the next job takes the new table
small_codes            seed_small_soft                 soft, fast and encode jobs on three-column codes at Z = 32 and Z = 48 (the second with full parity); on the default code a fallback and a soft job stopped two edges after their first write burst (WREADY 3%), a failing fallback stopped 300 edges after its grant, and one stopped while its grant is withheld, each by TIMEOUT and by an APB abort except the fallback in its output pass. Each stopped word is first sent alone to time its stage, then again to be stopped
fallback_order         seed_fallback_behind_soft       at HDD_ITER 1 and EMS_ITER 1, a default-code word that decodes on the fast path, then two or three hard words that the fast path fails and that end REREAD on the soft path, and a soft word left UNCORRECTABLE, the last three on an eight-column code at Z = 32. The fallbacks wait behind the CRC pass of the first word. The soft word's last beat is held back and let go from 10 edges before to 10 edges after the edge at which its entry into the soft queue meets the first fallback's hand-over, found from a fallback and a soft word sent alone, and on until the soft word completes behind every fallback. The sweep runs with two and three fallbacks after a blocker soft word that holds three pages for a withheld grant is aborted, so that the fallbacks' pages are out of header order, and with three fallbacks from an idle pool (63 offsets at full size). The scoreboard checks that the fallbacks complete in header order, every fallback must complete on the soft path, and in each sweep the soft word must complete ahead of every fallback at one offset and behind them all at another. The test prints the number of offsets run
random_soft            seed_soft_mix, seed_soft_churn  the random traffic below with soft jobs (30% of decodes, random graded table, 4% erased, DMA errors on 10% of OK jobs), EMS_ITER changes while drained, 120 frames
random_soft_reset      seed_soft_reset_rain            the same with a reset every 15 frames, 90 frames, in ``make regress`` only
=====================  ==============================  ===========================================================================================

The other seven tests of the soft group (soft_table_floor, full_parity_loop_zero, soft_stop_loading, soft_short_outcomes, soft_cut_in_plane_a, soft_kill_slot_wait and write_queue_full) are described with the cover closure tests.

The stop layer of each word of early_stop_each_layer comes from a run of the model's layer steps one layer at a time, which also counts the decisions that the layer after the stop would change. The test fails when that run and the model's decode disagree on the decisions or the iteration count. The kills are aimed from the token hold times of the first words of each code, sent alone, and ``+length`` scales the number of batches (18 at full length, at least 6). When kills leave a code short of its distinct stop layers, up to six more pairs of words are sent back to back.

A kill is held to an outcome only when it acts while its word holds the token, after the grant and before ``tok_req`` falls. An abort header acts at its acceptance, an APB abort one edge after its write completes, and a cycle limit at some edge of the 32 after it is reached, so every one of those edges must lie in the hold. The job is then in the soft engine, or in its output pass if the decode ends at that edge, and the interface specification gives ABORTED or TIMEOUT on the soft path for both. A kill that lands elsewhere is checked by the scoreboard alone.

Which stop layers complete is not a rule of the design. The words are drawn from the random stream that the bus models also draw from in every cycle, and a killed word does not count, so a change of RTL timing moves the spread with no fault. Whether an aimed kill lands in a hold depends on the fit of the hold times, and a request made while a frame is offered may be accepted or denied. The test therefore counts these in the ``layer_stop`` cover bins (see Cover points) and does not fail on them.

early_stop_each_layer was run alone with ``+test``, ``+seed`` and ``+length`` on the model of ``make test-top-soft``, on the RTL of commit f8126a0 on a loaded machine. The four full-size runs gave the same cycle counts on commit 1aa218e. Every run passed and hit all four ``layer_stop`` bins. A kill counts as landed when it acted in its word's token hold.

==============  ======  =======  =====  ==================  ==================  ============  ===============  ====
seed            length  cycles   words  default code stops  small code stops    kills landed  accepts, denies  time
==============  ======  =======  =====  ==================  ==================  ============  ===============  ====
seed_stop_walk  35%     37,793   22     4 layers, 3 to 6    10 layers, 1 to 13  1 of 3        1, 1             13 s
seed_stop_mix   35%     43,281   21     5 layers, 3 to 8    8 layers, 2 to 12   3 of 3        1, 1             17 s
seed_stop_walk  100%    102,622  49     9 layers, 1 to 10   18 layers, 1 to 23  3 of 9        5, 1             42 s
seed_stop_mix   100%    80,567   50     6 layers, 3 to 8    14 layers, 1 to 16  8 of 9        5, 1             42 s
==============  ======  =======  =====  ==================  ==================  ============  ===============  ====

Every kill ended its word on the soft path, including those that landed after the token was released. One to three words per run had a next layer that would have changed a decision. The reduced build (the entry of ``make test-top-reduced``, run alone at full length) passes seed_stop_walk in 51,921 cycles and 29 s with 46 words, 6 stop layers from 1 to 7 on code 0 and 18 from 1 to 29 on the small code, 6 of 9 kills landed and 6 requests accepted. No run stopped at layer 11 of the default code, because late stops are rare at the error rates the search steers to and it takes any layer once its patience runs out.

The early-stop case was found with the model: default code, sector from ``std::mt19937_64`` with the stored seed (one byte per draw), the stored bit positions of the hard plane flipped, soft planes zero and the reset die table. The test recomputes it with the model and fails when the model no longer stops at layer 0 with a later change. The throughput seed of ``perf-soft`` is ``seed_soft_stream`` (16 codewords, the first 4 not counted).

Random seeds are ``seed_busy_ports``, ``seed_mixed_codes``, ``seed_tag_churn`` and ``seed_abort_rain`` (300 frames each) and ``seed_reset_storm`` and ``seed_reset_drizzle`` (200 frames each with a reset every 15). The throughput seed is ``seed_full_stream`` (40 codewords, the first 8 not counted).

Stress tests
~~~~~~~~~~~~

These tests load one resource past what the other tests reach and check the exact outcome. They are in ``dv/top/tb_stress.cpp`` and run in the stress group (``make test-top-stress``).

======================  ============================  ===========================================================================================
test                    seed                          checks
======================  ============================  ===========================================================================================
abort_storm             seed_abort_storm              abort headers for idle tags on every cycle the command port takes one, and APB aborts of idle tags one after another (one idle cycle or more between transfers, 30% with random bits above the tag field), in runs of 40, 900, three of 300 and 100 headers. Between the runs, four three-column Z = 32 jobs each followed at once by an abort header, two default-code jobs aborted over APB while they load, and two decodable jobs that no abort targets. Every aborted job must complete ABORTED and the others OK_FAST. The test fails unless the testbench's own backlog of ignored aborts beyond one a cycle passes 200, and then requires ABORT_IGN to equal exactly the number of aborts that reached an idle tag, and IRQ_STATUS.ABORT to be set
stray_axi_responses     seed_stray_beats              40 jobs on the default code and a six-column Z = 64 code (hard jobs with light errors, hard jobs that fall back, soft jobs on a graded table, encode jobs), every port with random backpressure and latency, and an idle stretch of 200 to 600 cycles after every eighth job. The DRAM model sends stray B and R beats at 20 per mille (``+axi_stray`` sets another rate). Every completion is checked against the model like in every other test, and at the end IRQ_STATUS must read zero, STATUS must show no active tag and 8 free pages, and the statistics must match. The test fails unless at least 20 stray B beats and 20 stray R beats were taken, 10 of them while a job was active
rlast_early             seed_short_burst              an encode job on the default code whose burst at sector beat 0, 40, 70 or the last but one comes one beat short with RLAST on its last beat sent, with ARREADY at 80%, R latency up to 40 cycles, R gaps and backpressure on the encoder and completion streams. The job must complete DMA_ERROR with a full frame marked bad, and two encode jobs started after its completion OK_ENCODE with the model's codewords. One resync must be enough, and no read address may be first offered in it
rlast_missing           seed_open_burst               the same fault points with RLAST low on every beat of the burst, which leaves one RLAST owed for good. The faulted job must complete DMA_ERROR. Two encode jobs queued behind it with a cycle limit of 3,000 must complete TIMEOUT without offering a read address or sending a frame, the resync must stay open, QACTIVE must stay high for 300 cycles with no tag active, and a Q-channel request must be neither accepted nor denied in the next 300. After a reset two encode jobs must complete OK_ENCODE
rlast_overrun           seed_extra_beat               three encode jobs back to back at R latency up to 150 cycles, one burst sent with an extra beat that alone carries RLAST, and the later bursts' beats after it. Six rounds: on the default code in the first job at sector beat 40 and in the second job's first and last bursts, and on a code of 21 columns with Z = 144, which reads 2,048 bytes into a 512-byte aligned buffer as four bursts of 16 beats, in the first, second and third job. Besides the scoreboard's rules, each round must need one resync and offer no read address in it, the faulted job must complete DMA_ERROR, and an encode job queued at the earliest end of the resync must complete OK_ENCODE. One round at least must reach two jobs with the fault
rlast_overrun_pause     seed_pause_after_extra_beat   two jobs on the 21-column code, an extra beat on the second job's third burst, and the slave idle for 20, 80 or 200 cycles after it. The checks of rlast_overrun
stray_r_while_stalled   seed_stray_on_full_buffer     with the encoder stream held, a default-code job shows how many read beats the encoder takes before it stalls with beats owed. A code that reads that many beats is loaded, and one job on it runs until its reads have ended. A stray R beat (RID 0, RLAST, OKAY) is then offered with ARREADY left open, and a second job is queued. A beat of the second job taken while the stream is held shows that the buffer had room, and the attempt is repeated one beat longer (one shorter after a stall with beats owed, six attempts at most). The stray beat must be taken while the stream is held and while no read burst is outstanding, and the three jobs of the attempt must complete OK_ENCODE with the model's codewords
======================  ============================  ===========================================================================================

Results (``make test-top-named TOP_TESTS=abort_storm`` and ``TOP_TESTS=stray_axi_responses``):

- abort_storm sends 1,944 abort headers and 948 APB aborts in 2,844 cycles. 2,886 of them reach an idle tag, 647 cycles carry two, and the testbench's backlog beyond one a cycle peaks at 487. It passes since the tracker passes the count of each cycle to ABORT_IGN, which reads exactly 2,886. With the earlier 6-bit backlog it read 2,423. The run takes 4,844 cycles.
- stray_axi_responses takes 1,063 stray B beats and 2,770 stray R beats in 56,479 cycles, 3,676 of them while a job is active, and all 40 completions match the model. On the RTL before bgn_dma dropped such beats it stopped at cycle 646, at the first stray B beat, on the bound assertion a_b_issued of bgn_dma.

Results of the RLAST tests and stray_r_while_stalled (``make test-top-stress``, on the RTL with the owed RLAST count):

- rlast_early passes in 3,404 cycles. The faulted job had 9, 7, 5 and 1 bursts owed at the early RLAST in its four rounds, it was the only job reached, and the resync could end 132, 115, 62 and 2 cycles after the misplaced beat.
- rlast_missing passes in 19,552 cycles. In each of its four rounds the faulted job completed DMA_ERROR, one RLAST stayed owed, the two jobs behind it completed TIMEOUT without a read address or a frame, QACTIVE stayed high and the Q-channel request went unanswered, and after the reset both jobs completed OK_ENCODE. This form of the test has not run on the RTL before the owed RLAST count, whose resync ended once the bursts had ended.
- rlast_overrun passes in 5,406 cycles. Every round needed one resync and offered no read address in it. The fault reached 2, 2, 2, 3, 2 and 1 jobs, with 16, 16, 10, 11, 5 and 4 bursts owed, 48, 32, 16, 16, 16 and 16 beats of the slave were dropped after the bursts had ended, and each job queued at the earliest end of the resync completed OK_ENCODE. In the earlier form of the test, on the RTL before the owed RLAST count, three rounds failed, because the resync ended while 48, 47 and 15 beats of the slave were still to come.
- rlast_overrun_pause passes in 2,231 cycles. For pauses of 20, 80 and 200 cycles the resync could end only 38, 99 and 218 cycles after the misplaced beat, once the 16 beats of the last burst had come and been dropped, and the job queued then completed OK_ENCODE. On the RTL before the owed RLAST count the resync ended 17 cycles after the misplaced beat for every pause.
- stray_r_while_stalled passes in 4,242 cycles. The encoder takes 72 read beats with its stream held, and a code that reads 72 beats filled the buffer at the first attempt. The stray beat offered at edge 1,795 was taken at edge 1,796 with no burst outstanding. On the RTL before the fix it was taken only after the stream was released, at edge 3,799 with 6 read bursts outstanding, as the first beat of the second job's burst, and that job completed DMA_ERROR.

Cover closure tests
~~~~~~~~~~~~~~~~~~~

These tests aim at cover bins and lines that the other tests leave at zero (see Code coverage). They are in ``dv/top/tb_closure.cpp`` and run in the directed, encode and soft groups. write_queue_full is in ``dv/top/tb_soft.cpp`` instead, because it reads a probe through the model's root, and the gate-level top builds, which have no such probe, leave that file out. Besides the field-by-field check of every completion against the model, each test asserts the case it was written for (a status, a path, a bin reached), so a timing change that misses the case fails the test instead of passing it. The run times are wall time of one process with ``make test-top-named`` on a loaded machine (load about 16 on 8 cores), most of it the model drawing words.

=======================  ========  ===========================  ====================  ================================================================================
test                     group     seed                         run                   checks
=======================  ========  ===========================  ====================  ================================================================================
encode_stop_queued       encode    seed_reads_held_off          5,313 cycles, 0.8 s   ARREADY held low under a line of six encode jobs, so none can issue a read; the sixth is stopped by an abort header, an APB abort and a cycle limit of 64 in turn, and completes ABORTED or TIMEOUT once, with no read and no frame; the other five, a job on the stopped tag and one on another tag encode against the model
encode_stop_late         encode    seed_slow_read_data          3,858 cycles, 0.4 s   encode jobs aborted by header and over APB while reading slow read data send a full frame marked bad; an abort that meets the last beat already offered leaves the frame good and OK_ENCODE; encode frames with 300 stray data beats stopped while loading end ABORTED or TIMEOUT on the parser path; a DECERR read gives DMA_ERROR and a bad frame; an encode job on a 36-column code
encode_abort_taken_in    encode    seed_abort_behind_held_read  18,952 cycles, 3.0 s  two encode jobs with ARREADY held low under the first, so the second can issue no read; the second is aborted by a header 0 to 300 edges (step 20) after its own header, and each of the 16 stops must complete ABORTED with no read and no frame while the first job and a job on the stopped tag and one on another tag encode against the model
encode_timeout_taken_in  encode    seed_limit_behind_held_read  15,571 cycles, 2.4 s  the same with cycle limits of 1 to 281 (step 20) on the second job, each of the 15 stops completing TIMEOUT with no read and no frame
completion_races         directed  seed_same_cycle              8,119 cycles, 1.1 s   an APB abort of a tag whose completion is queued is ignored; a header offered in the cycle its tag's completion is accepted is dropped as a duplicate; four clean words with write responses up to 1,500 cycles late reach 16 open write bursts; AWREADY held low for 300 cycles
stop_at_last_beat        directed  seed_last_beat_window        15,082 cycles, 1.3 s  a clean hard frame aborted over APB from 6 edges before its last beat to 10 after (ABORTED on the parser path up to 3 before), and cycle limits from 6 below the frame length to 40 above; every job ends once, and a decodable job follows
abort_twice              directed  seed_second_abort            13,665 cycles, 1.5 s  a job waiting in the fast-path queue behind a 16-iteration decode is aborted twice, by two headers, header then APB, APB then header and two APB aborts, a few cycles apart, and then by a header and an APB abort with the header accepted from two cycles before the APB abort acts to three after it (one of them in the same cycle); each completes ABORTED and raises ABORT_IGN by exactly 1
encode_abort_twice       encode    seed_finished_frame          1,229 cycles, 0.1 s   an encode job with its last beat held on the output is aborted twice (two headers, then a header and an APB abort); the frame stays good, the job completes OK_ENCODE and ABORT_IGN rises by exactly 2
soft_table_floor         soft      seed_table_at_minus_32       11,567 cycles, 9.4 s  die entries 4 and 5 written as -32 read back as -31; two soft words that need iterations and a clean one decode OK_SOFT through them, each with bits at -31
full_parity_loop_zero    soft      seed_loop_shift_zero         2,495 cycles, 1.1 s   full-parity codes with loop shift d = 0 loaded over APB (Nb 8 with Z = 64, Nb 5 with Z = 45), and one with g = 1 refused with reason 9 (an encode job on it ends CODE_ERROR); on each code two encode jobs, a fast decode, a soft decode and a fallback against the model; every encoded word has H c = 0 in the model and carries its sector and CRC, and decodes in zero iterations when sent back
soft_stop_loading        soft      seed_soft_frame_cut          10,842 cycles, 5.5 s  a soft frame aborted over APB in plane A and one timed out at a limit of 200 of its 864 beats, both ABORTED or TIMEOUT on the parser path; a clean soft word; a clean soft word written with SLVERR and a fallback written with DECERR, both DMA_ERROR on the soft path
soft_short_outcomes      soft      seed_one_iteration           7,191 cycles, 2.1 s   at EMS_ITER 1: soft frames with CODE_ERROR and LENGTH_ERROR, an erased soft page, a wrong codeword read clean as a soft and as a hard job (UNCORRECTABLE with the CRC flag in zero iterations on the soft path), a soft word left UNCORRECTABLE and a fallback left REREAD, each with its path, CRC flag and iteration count
soft_cut_in_plane_a      soft      seed_tlast_after_hard_plane  6,886 cycles, 1.3 s   four pairs of soft frames sent at full rate with TLAST on beat 1, 2, 3 or 4 of plane A, each completing LENGTH_ERROR on the parser path with zero counts, and a decodable hard job behind each pair; the eight frames take 24 pages, so a lost page release would stall the hard jobs and the soft job that follows, and STATUS must end with no active tag and 8 free pages
soft_kill_slot_wait      soft      seed_output_slots_full       10,042 cycles, 6.0 s  AWREADY held low while a fallback and then a soft job decode into the two soft output slots (the eight pages hold no more than two soft jobs and a fallback); the soft job behind them must not request the token, is aborted over APB while it waits for a slot and completes ABORTED on the soft path with no write, and once AWREADY is released the other two write their data and complete OK_SOFT, followed by one more soft decode
write_queue_full         soft      seed_held_write_address      3,803 cycles, 0.6 s   AWREADY held low under a zero-iteration soft word, so its writes hold the DRAM stage; behind it a fast word with data waits in the two-entry write queue with a fast failure (fallback disabled) behind that, so the next fast word with data ends its CRC pass with the queue full (``bgn_dma.v`` line 369). The test waits for that case on the probe ``crc_held_seen``, checks that the held word has not completed 100 cycles later, then releases AWREADY, and every completion is checked against the model
=======================  ========  ===========================  ====================  ================================================================================

Run one after the other, the eight tests other than encode_abort_taken_in and encode_timeout_taken_in took 22.6 s, and those two take 3.0 s and 2.4 s. soft_cut_in_plane_a and soft_kill_slot_wait were timed later, at a load of about 8, write_queue_full later still, and abort_twice and encode_abort_twice on two cores of their own.

Power tests
~~~~~~~~~~~

The power group reads the four clock enables from the model through their public wires in bgn_top (see the interface specification, Power). A drop is counted in edges, from the edge at which the testbench samples the port event that ends an engine's work to the first edge at which it samples the enable low, and a test fails above 16. The event taken for each engine is the last one at the ports that the engine's own work produces:

==============  ===============================================================================================
engine          event taken as its queue emptying
==============  ===============================================================================================
encoder         the TLAST beat of the last frame accepted on the encoder stream
fast path       the REREAD completion of a job that the fast path fails with CTRL.fallback clear, first offered on the completion port, since that job writes nothing and hands its result over at once
soft engine     the first edge with ``tok_req`` and ``tok_gnt`` both low after the last codeword
output path     the last write response
==============  ===============================================================================================

A successful fast-path decode is not used for the fast path, because its CRC pass (4,320 bytes at 32 bytes a cycle) lies between the fast path's idle point and its first write, which would loosen the bound by more than 130 cycles. Every test that watches the Q-channel also fails when any enable is on while ``qaccept_n`` is low, except at E2, because a release into Q_STOPPED still clocks the engines at that edge.

=====================  ==============================  ===========================================================================================
test                   seed                            checks
=====================  ==============================  ===========================================================================================
fast_enable_drop       seed_fast_then_silence          fallback off, three decodable hard jobs and one that the fast path fails, twice: the fast-path enable was on and drops in time, and the encoder and soft enables stay off; then the same work with a stop requested at the last completion
output_enable_drop     seed_writes_then_silence        four decodable hard jobs with write responses up to 80 cycles late and WREADY 70%, twice: the output-path enable drops in time, and the encoder and soft enables stay off; then a stop at the next completion
encoder_enable_drop    seed_encode_then_silence        three encode jobs with read data up to 60 cycles late, the encoder stream ready always and then 60%: the encoder enable drops in time, and the fast-path and soft enables stay off; then a stop at the next completion
soft_enable_drop       seed_token_then_silence         a soft job and a fallback, each with the grant up to 10 cycles late and released at once and then up to 30 cycles late: the soft enable drops in time, the encoder enable stays off, and the fast-path enable stays off for the soft jobs
soft_idle_enable       seed_soft_then_silence          SOFT_CYCLES stays at zero during fast-path and encode traffic and stops rising within 32 cycles of ``tok_req`` falling after a fallback and a soft job
qchannel_token         seed_qreq_token                 a stop requested while the token is requested and while it is held is accepted only after the codeword completes, and one with a soft header offered is denied
reset_soft             seed_reset_token                resets with the token requested, held and a soft frame loading, each followed by a soft job and a fallback against the model
ems_budget_live        seed_ems_budget_in_traffic      EMS_ITER written while one soft codeword decodes applies to the next one only
power_share            seed_rated_stream               SOFT_CYCLES share at one default codeword per 819 cycles with one fallback in 100, failing at 3% or more, and the same figure at the full command rate
output_share           seed_rated_output               the same two streams, reporting the share of cycles with the output-path enable on beside the soft and fast-path shares (no target); fails if SOFT_CYCLES differs from the count of soft-enable edges, if the encoder enable comes on, or if any AXI handshake is seen with the output-path enable off
=====================  ==============================  ===========================================================================================

Unit testbenches
----------------

The syndrome and fast-path testbenches build their unit with its bound checker under the same Verilator options as the top and compare every answer with the reference model. The encoder word check is a Python script on the output of the encoder testbench.

=========================  ==================================================================================================
target                     checks
=========================  ==================================================================================================
``make test-syn``          Syndrome unit on 400 pages of eight codes (Z from 32 to 192, Nb from 3 to 36): codewords, single symbol errors, random words and erased pages with up to 139 zero bits. Each answer (page index, syndrome zero, erased against a random threshold sampled at the first column) is compared with the model, and so is the CRC verdict of 200 byte streams. Seventeen resets hit the traffic: one in mid-page, four more in mid-page and twelve at 0, 1 or 2 cycles after the last column of a page. The next page starts 0 to 3 cycles after release. During every reset, the first one included, the payloads are random with the valids low, and the last flag is held high except in mid-page. An answer with no page owed fails, so does any page or stream left unanswered except those lost to a reset.
``make test-hdd``          Besides the random jobs, one case takes the two-step reliability drop, the row a = 0, v_0 = v_1, r_n >= 2 of the update table in the algorithm specification (Hard-decision decoder). A three-column code at Z = 32 with three symbol errors reaches that row at least twice, and the model reaches the sent word after 9 iterations only with a drop of two (with a drop of one the job would end REREAD after 16). The case checks both before it compares the RTL result.
``make test-galois-enc``   Runs ``test-enc`` and checks H c = 0 on every good frame of the encoder unit testbench with the ``galois`` package, an implementation independent of the reference model. It fails when a word file is missing or the number of words differs from the count the testbench wrote.
``make test-galois``       Runs ``test-model`` and checks with the ``galois`` package the model's GF(64) tables, the default code (64 circulants, a parity block of full rank, no 4- or 6-cycles) and H c = 0 on every word that the model's encoder test wrote.
=========================  ==================================================================================================

``make test-syn`` passes with 388 pages answered, 12 lost to the 17 resets and 200 CRC streams answered. The same stimulus also passed with random initial state seeds 1 to 5, 8 and 9. The answers are checked for value, count and order, not for latency, which the unit contract does not fix.

The other unit targets of ``make test`` are described with their units: ``test-cnu`` in the check-node unit note (section Verification status), ``test-llr`` in the demapper note (section Verification), ``test-common``, ``test-ramtile`` and ``test-ramtile-strict`` in the shared primitives note (sections Verification and Macro tiling test), ``test-enc`` in the encoder note (section Verification), ``test-sch`` in the soft engine note (section Verification), and ``test-sch-v2c``, ``test-sch-vnu`` and ``test-sch-syn`` in the scheduler datapath note (section Verification). ``test-model`` builds and runs every test of the reference model, and fails when any of them reports a failed check.

Reduced configuration
~~~~~~~~~~~~~~~~~~~~~

Units that do not route at full size are laid out at a reduced size of the same RTL, and their testbenches run again at that size. BGN_REDUCED sets the largest circulant to 32 and BGN_REDUCED_NM the message length of the check-node lane to 4. The reduced targets build the RTL and the testbench C++ with the define in a build folder of their own, and they draw only codes at Z = 32. They are not in ``make test`` or ``make regress``.

=============================  ==============================================================================  ===========================================
target                         runs                                                                            result
=============================  ==============================================================================  ===========================================
``make test-hdd-reduced``      the fast-path testbench                                                         10,266 checks pass, 23 s
``make test-syn-reduced``      the syndrome testbench                                                          388 pages and 200 CRC streams answered, 14 s
``make test-sch-reduced``      test-sch-syn, test-sch-v2c, test-sch-vnu and the scheduler tests soft_default,  pass, 191 s with the reduced lane libraries
                               fallback_default, odd_codes, back_to_back, abort, token, kill_sweep,
                               iterations, layer_stop and random on its three seeds
``make test-cnu-reduced``      the model test test_ems_cnu at message length 4, then the check-node            merge length 5, 0 outputs differ, 36 s with
                               testbench on the reduced lane                                                   its build
``make test-top-reduced``      the top-level testbench on bgn_top from ``rtl/bgn_top_reduced.f``, 50 test and  49 of 49 pass, 2,123 completions, 1 min 58 s
                               seed entries of ``dv/tests/cases/reduced_top_tests.txt``                        with a warm compiler cache
=============================  ==============================================================================  ===========================================

The times were measured on two cores of a loaded eight-core machine. ``make test-reduced`` runs the fast-path, syndrome and scheduler targets above in one sub-make (``BUILD=$(BUILD)/reduced``, RTL and C++ built with BGN_REDUCED), so the reduced model and lane libraries are built once. test-cnu-reduced reads the reduced message length from the size header and builds the model with ``BGN_MODEL_NM`` set to it.

test_ems_cnu is also part of ``make test-model`` at the full length. It compares the model's check node with a reference written out again from the algorithm specification, 79,802 checks at any message length. Its first seed (0xC4EC) draws distinct input symbols, as the variable node sends them, and the second (0xC4ED) repeats them, which leaves few symbols for compaction and reaches its fill.

``make test-top-reduced`` builds the top-level testbench in the same folder with ``TOP_REDUCED=1``, which takes the reduced list in place of ``rtl/bgn_top.f``, and runs each entry with ``+code_table=`` and the reduced code as code 0. Its expected values come from the model, as at full size. The testbench expects the loader to refuse every circulant other than 32 with reason 1, and the random tests draw codes 1 to 3 at Z = 32. The test list names every test of the top-level groups, either with the seeds it runs on or with the reason it is skipped, and the target fails on a test that the list leaves out. It runs 53 tests on 55 entries: the directed tests of the fast path, the encoder and the soft path that need no full-size sizes, the enable-drop tests, the Q-channel tests other than qchannel_header, the stopped-clock and reset tests of the Q-channel, early_stop_each_layer, abort_storm and stray_axi_responses, and random_traffic, random_reset and random_soft on a seed of ``make test`` each and random_soft_reset on its one seed, with seed_reduced_traffic and seed_reduced_soft_mix added for the reduced build. The result in the table above is that of the 49 entries before early_stop_each_layer joined. early_stop_each_layer gives its small code 24 columns at the reduced size, because eight columns at Z = 32 (256 symbols) seldom stop past layer 10. Its spread of stop layers is a cover point and not part of its pass rule (see its entry above). The 34 skipped tests fall into four kinds:

- tests that wait for a beat, a burst count or a byte offset of a full-size frame or sector (a reduced hard frame has 48 beats and a sector 720 bytes),
- tests that load circulants other than 32 or the word of ``early_stop_layer0.txt``,
- budget_change, whose first word falls back to the soft path on the reduced code,
- the throughput and clock-enable share figures, which are figures of the default code.

The reasons are given test by test in the list.

The reduced tests use ``dv/tests/cases/reduced_code.txt``, a 2 x 32 code at Z = 32 that ``dv/model/gen_default_code.py --reduced`` writes from seed 0x42474E32. It keeps girth 8 and an invertible parity block. It does not keep the coefficient rule against weight-4 codewords, which a five-minute search did not satisfy, nor the soft engine's turnaround rule, which two groups per layer cannot hold. The scheduler therefore stalls at every layer turnaround on this code, and its cycle counts say nothing about throughput. The scheduler's abort test draws its kill points from 20 cycles after the first page read to a limit that shrinks with the code length, 9,000 cycles on the default code and 1,500 at Z = 32.

Not exercised at the reduced size:

- drain_wait, which needs a circulant that is not a multiple of 16,
- the split slot write of a window that wraps at Z, because 32 is a multiple of 16,
- the throughput figure, which needs the default code,
- fast-path lanes at or above the code's Z, because the reduced build loads only Z = 32.

Formal
------

The tag tracker (``bgn_cmd_tracker``), the power unit (``bgn_pwr``) and the scheduler's decision queue (``bgn_sch_queue_ram``) are proved with SymbiYosys by ``make prove``, in a proof run and a cover run each. Each sits in a wrapper in ``dv/formal`` that drives its inputs freely, apart from the assumptions below, and keeps its own shadow of the state under proof. The tracker is proved at its full size of 32 tags, the power unit has no size parameter, and the queue is proved at a reduced size (see below).

Every assumption of the tracker and power unit wrappers stands for a rule of a real neighbour, and the same rule is a concurrent assertion in the bound checker of ``bgn_cmd`` or ``bgn_pwr``, so the top-level tests check it on the real units. Every property is written twice under one name: as an immediate assertion in the wrapper, because the Yosys front end takes no temporal SVA, and as a concurrent assertion in the bound checker. Each wrapper also has cover statements, and the cover task fails unless every one is reached, so we know the assumptions leave the proved cases reachable.

=============  ===========================  ======================  ================================  ========
run            wrapper                      engine                  depth                             result
=============  ===========================  ======================  ================================  ========
tracker-prove  ``bgn_cmd_tracker_fv``       smtbmc, bitwuzla        k-induction, 3                    proved
tracker-cover  ``bgn_cmd_tracker_fv``       smtbmc, yices           up to 40, all reached by step 6   reached
pwr-prove      ``bgn_pwr_fv``               abc pdr                 unbounded                         proved
pwr-cover      ``bgn_pwr_fv``               smtbmc, yices           up to 24, all reached by step 8   reached
queue-prove    ``bgn_sch_queue_fv``         abc pdr                 unbounded                         proved
queue-cover    ``bgn_sch_queue_fv``         smtbmc, yices           up to 40, all reached by step 18  reached
=============  ===========================  ======================  ================================  ========

The scheduler's decision queue (``bgn_sch_queue_ram``, 8 words of 2 bits in the proof) is proved against a plain first-word-fall-through queue in its wrapper, which the assertions a_valid_same and a_head_same compare with the RAM form in every cycle after reset. The one assumption is that no push meets a full queue without a pop, which a_no_overflow of bgn_sch_queue_chk asserts in every scheduler run. The covers reach a push and a pop on a full queue, a head taken from RAM read data in the cycle of a pop, a RAM write while the head is popped, a flush with a read in flight and a read at the last fetch index before the pointer wraps. Unlike the other wrappers' properties, a_valid_same and a_head_same have no concurrent twin, because the reference queue exists only in the wrapper. The queue's own checker assertions (bgn_sch_queue_chk, bgn_sch_queue_ram_chk) are not read by the proof and are checked in simulation only.

The target fails unless every run ends in a pass, so a counterexample, an undecided induction or an unreached cover fails it. Logs go to ``build/formal/``. ``make prove`` took about 40 s of wall time before the queue runs were added, most of it the tracker's base case. With them it took 59 s with ``-j2`` on a loaded machine, queue-prove the longest at 47 s.

With the checker assertions bound, ``make test-top``, ``make test-top-random`` (its two CI seeds), ``make test-top-soft``, ``make test-top-encode``, ``make test-top-stress``, ``make perf-power``, ``make perf-fast`` and ``make perf-soft`` pass on commit 36a7016, including the reset and QACTIVE assertions of the Q-channel below. Of the seeds that moved to ``make regress``, only seed_abort_rain has run with the checkers, before those assertions were added, and passed.

As a check that the proofs can fail, the mutant rows of the two units were applied to copies outside the mutant runner and run through the proofs. M13 and M16 of the tracker fail ``a_kill_only_active`` and ``a_kill_rises_owed`` in the base case, M29 fails ``a_reset_quiet``, and M30 fails ``a_active_follows``. M15, which breaks the deadline arithmetic, passes the tracker proof, as expected from what that proof leaves out (see below).

Tag tracker
~~~~~~~~~~~

The wrapper keeps two counters per tag: accepts less completions sent on the port, and commits less completions sent. A tag is owed while the two differ and queued while the second is not zero. Both are three bits wide, so a second accept or commit shows as 2 instead of wrapping into a legal value. The wrapper also keeps each tag's code and the count of aborts ignored in the previous cycle.

The neighbours are modelled by these assumptions:

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - assumption
     - why it holds
     - checker assertion
   * - a header is accepted only for a tag that is not active
     - the parser drops a header whose tag is active as a duplicate
     - ``a_alloc_free_tag``
   * - a parser commit names the tag accepted in that cycle or an owed tag
     - the parser completes a header-only error frame at its header, otherwise the frame it owns
     - ``a_prs_commit_once``, ``a_prs_commit_with_alloc``
   * - the output path and the encoder offer completions only for owed tags
     - they hold a job only after the parser has handed it over, and a job is in one place
     - ``a_offer_owed``, ``a_prs_commit_not_offered``
   * - an engine commit is a taken offer, at most one a cycle
     - the completion queue takes one engine offer a cycle
     - ``a_one_push``
   * - an offer keeps its tag and status until it is taken
     - stream rule of both completion inputs
     - ``a_dma_cpl_hold``, ``a_enc_cpl_hold``
   * - a completion sent on the port is a committed one
     - the completion queue holds only committed completions
     - ``a_cpl_only_queued``

Aborts of either source, the cycle limit and the encoder's completion status are left free. Note that the parser's rule is assumed on the tracker's own active bits, while ``a_alloc_free_tag`` below is proved on the shadow, so it holds only if the tracker keeps every accepted tag active until its completion is sent. The properties are:

================================  ================================================================================================
property                          meaning
================================  ================================================================================================
``a_alloc_free_tag``              an accepted tag is free in the shadow
``a_active_is_owed_or_queued``    every tag has at most one open job and one commit, and its active bit equals the shadow
``a_cpl_only_queued``             a completion sent on the port belongs to an active tag
``a_kill_only_active``            only active tags are marked killed
``a_kill_rises_owed``             an abort or timeout marks only an owed tag whose completion is neither committed nor offered
``a_abort_marks``                 an abort of such a tag, from a header or from APB, marks it in the next cycle
``a_kill_held``                   a mark stays until the tag's completion is sent
``a_timeout_is_kill``             the timeout flag is set only with a mark
``a_kill_kind_held``              the timeout flag does not change while the tag is marked
``a_active_count``                the active count equals the number of active tags
``a_code_busy``                   a code is busy exactly while an active tag or a header accepted in the cycle uses it
``a_ignored_count``               every abort of a cycle either raises a mark that no timeout raised or is counted, so the count one cycle later plus the marks raised by aborts equals the aborts plus the marks that an encoder frame did not honour (0 to 3 a cycle)
``a_marked_abort_ignored``        an abort of a tag that is already marked is counted
================================  ================================================================================================

Together they give the tracker's half of one completion per accepted tag. A tag stays active from its accept until its completion is sent, so no second job can take it and no completion finds it free. Accept, commit, send, abort and timeout can meet in any combination in one cycle. A mark set by an abort or a timeout stays visible to the stage holding the job until that job's one completion leaves. Two more assertions tie the tracker's queued bits and code words to the shadow, so that the induction closes (``a_queued_matches``, also in the checker, and ``a_code_matches``).

Not proved here: the deadline arithmetic and the sweep bound (a timeout within 32 cycles of the limit), which the directed test timeout covers, and the rules of the parser, the engines and the completion queue, which are assumed.

Q-channel
~~~~~~~~~

The wrapper drives ``bgn_pwr`` with these assumptions:

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - assumption
     - why it holds
     - checker assertion
   * - QREQn falls only in run and rises only after an accept or a deny
     - four-phase rule of the controller
     - ``a_req_falls_in_run``, ``a_req_rises_after_answer``
   * - a header is taken only with TVALID, at a frame boundary, on an open port
     - the parser's header ready is gated by ``pwr_cmd_close``
     - ``a_fire_at_boundary``, ``a_no_header_closed``
   * - a closed port stays at the frame boundary
     - the parser leaves its header state only by taking a header
     - ``a_boundary_held_closed``
   * - a tag turns active only after a header is taken
     - the tracker allocates only for an accepted header
     - ``a_busy_needs_header``
   * - a queued completion keeps its tag active
     - a tag is freed when its completion leaves the queue
     - ``a_pending_active``
   * - the soft engine leaves idle only for a job and is not idle while it requests
     - it accepts a job only in its idle state, and its idle flag includes ``tok_req``
     - ``a_soft_starts_with_job``, ``a_token_not_idle``
   * - the soft engine holds ``tok_req`` while its clock enable is off
     - ``tok_req`` is a flop behind the soft engine's clock gate
     - ``a_gated_token_held``
   * - no tag is active, the soft queue is empty and the soft engine is idle in the first cycle after reset
     - the tracker, the pool and the soft engine take the same reset as ``bgn_pwr``
     - ``a_reset_idle``

The properties are:

==============================  ========================================================================================================
property                        meaning
==============================  ========================================================================================================
``a_accept_or_deny``            QACCEPTn and QDENY are never asserted together
``a_accept_on_request``         QACCEPTn falls only while QREQn is low
``a_accept_release``            QACCEPTn rises only after QREQn has risen
``a_deny_on_request``           QDENY rises only while QREQn is low
``a_deny_release``              QDENY falls only after QREQn has risen
``a_accept_held``               an accept is held while QREQn stays low
``a_deny_held``                 a deny is held while QREQn stays low
``a_accept_returns_to_run``     QREQn high while QACCEPTn is low, after an accept or after reset, raises QACCEPTn and opens the command port at the next edge
``a_deny_returns_to_run``       QREQn rising after a deny drops QDENY and reopens the command port
``a_accept_idle``               an accept follows a cycle with no active tag, no queued completion, no DRAM work and no token
``a_accept_no_token``           an accept follows a cycle with ``tok_req`` and ``tok_gnt`` low
``a_accept_engines_idle``       an accept follows a cycle in which every engine is idle and no job or result is offered to any engine
``a_deny_has_cause``            a deny follows a header taken while closing or TVALID high while waiting
``a_reset_quiet``               QACCEPTn and QDENY are low and the command port is closed while reset is asserted
``a_reset_held``                after reset QACCEPTn and QDENY stay low, the port stays closed and no header is taken until QREQn is high at an edge
``a_closing_header_denied``     a header taken while closing is never answered with an accept
``a_stopped_quiet``             while stopped the port is closed, no header is taken, no tag is active and every enable is off, except in the first cycle after reset
``a_stopped_no_token``          while stopped the soft token is not requested
``a_token_clocked``             the soft engine is clocked while it requests or holds the token, unless stopped
``a_active_follows``            QACTIVE is high in the cycle after pending work or an offered command
``a_active_on_request``         QACTIVE is high in every cycle with TVALID or PSEL high
``a_idle_inactive``             QACTIVE is low in the cycle after a cycle with neither, unless TVALID or PSEL is high in that cycle
``a_enable_when_busy``          each engine's enable is on while it has work, unless stopped
``a_enable_drops``              each engine's enable is off by the 16th cycle without work
``a_out_clocked_after_reset``   the output path is clocked in the first cycle after reset
==============================  ========================================================================================================

The engines' idle flags and work terms are left free. A first version of the proof assumed instead that an engine has work only while a tag is active, a completion is queued, the output path is busy or the token is held, because the power unit then read the engines only through those terms. The top-level tests showed that the neighbours do not keep that rule: the encoder's idle flag is low in the first cycle after reset with no job. So the power unit now counts every engine's work term in its accept decision and in QACTIVE, and the proof needs no rule about the engines.

The enables end at the clock gates inside ``bgn_pwr``, so the wrapper reads them from the unit's own wires by hierarchical reference. The gates themselves and their clocks are not part of the proof.

The wrapper's reset is free after the first cycle, so the proof also takes a reset in Q_STOPPED, one in the middle of a handshake and a release with QREQn either low or high. In the first cycle after reset ``bgn_pwr`` has not yet decided between Q_STOPPED and Q_RUN. QACCEPTn is low in that cycle, but the engines are still clocked for their work, so ``a_stopped_quiet`` leaves the cycle out and ``a_token_clocked`` and ``a_enable_when_busy`` count it as running. Besides the accepts and denies, the covers reach a command and an APB access raising QACTIVE while stopped, a reset while stopped after an accept, a release straight to run, a release that stays stopped and the resume from it.

``a_active_on_request`` holds in the proof in the step of the request itself, so no clock edge lies between TVALID or PSEL and QACTIVE, and a request reaches the controller while clk is stopped.

Not proved here: that a request is answered at all, because that depends on the instance draining, which the directed tests single_job_idle and qchannel_header and the power tests cover.

Cover points
------------

The top-level testbench counts its cover bins in C++ (``dv/top/tb_cover.cpp``), because Verilator ignores ``binsof`` and its ``get_coverage()`` returns 0. Every bin is declared when a test starts, so a bin that no test reaches still reads zero, and a hit on a bin that is not declared fails the test. A plain build prints the bins that a test hit at the end of its log. A coverage build also files each bin as a user point of the coverage data, and ``make coverage`` prints every bin with its count over all CI tests and marks a bin without hits as a hole.

The bins are plain crosses, declared only for the cells that the interface specification allows:

==============================================  ==========================================================================================
bins                                            counted when
==============================================  ==========================================================================================
``outcome.<kind>.<status>.<path>``              a completion is accepted, with kind hard, soft, encode or other (unknown opcode); 37 legal cells, UNCORRECTABLE split into UNCORRECTABLE (crc 0, soft jobs only) and UNCORRECTABLE_CRC
``zero_iterations.<kind>.<status>.<path>``      the same with an iteration count of 0, for OK_FAST and UNCORRECTABLE_CRC on the fast path and OK_SOFT and UNCORRECTABLE_CRC on the soft path
``stop.<abort|timeout>.<path>.<stage>``         an ABORTED or TIMEOUT completion, with the stage taken at the edge where the abort reached the tag or the cycle limit ran out (stages below)
``abort.<header|apb>.<result>``                 an abort of an idle tag (idle_tag), one that stopped its job (stopped), and one whose job completed anyway (lost_to_completion)
``code.<fast|soft|encode>.<shape>``             a completion of that path that is not ABORTED or TIMEOUT, by the code's Z (z32, z192, z_multiple_16 for the other multiples of 16, z_not_multiple_16) and Nb (nb3, nb36)
``token.<grant>``                               a grant seen one edge after the request (at_once), later (late), or a request left waiting while the arbiter model withholds the grant (withheld)
``qchannel.<state>``                            the Q-channel enters run, request, stopped, exit, denied or continue, decoded from QREQn, QACCEPTn and QDENY
``dram_error.<read|write>.<slverr|decerr>``     an R or B response with that code is accepted
``backpressure.<port>``                         a cycle with VALID high and READY low on cmd, cpl, enc, aw, w, b, ar or r, or PREADY low in an APB access phase
``event.<name>``                                the single events below
``layer_stop.<point>``                          early_stop_each_layer only: spread_default_code and spread_small_code once per run whose words completed on the soft path at 6 or more distinct stop layers of the default code and 12 or more of the small code at full length (3 and 6 at 35%), kill_in_decode for each aimed kill that acts while its word holds the token, and next_layer_change for each word completed on the soft path whose next layer would have changed a decision
==============================================  ==========================================================================================

The testbench declares 136 bins: 37 outcome cells, 5 zero-iteration cells, 18 stop cells, 6 abort bins, 18 code bins, 3 token bins, 6 Q-channel states, 4 DRAM error bins, 9 backpressure ports, 26 single events and 4 layer_stop points.

The stages of the stop cross are seen at the ports:

- parser.loading: the frame's last beat was not yet accepted. parser.queued: it was, and the parser still reported the stop.
- fast.decoding and soft.decoding: loaded, and no write burst accepted yet. soft.token_wait: as decoding, while ``tok_req`` is high without ``tok_gnt`` and no other loaded job is bound for the soft engine. A job that waits in the soft queue behind another one therefore counts as decoding.
- fast.writing and soft.writing: at least one write burst accepted.
- encode.before_read and encode.reading: whether a read burst was accepted.

The single events are kept from the first cover list:

=================================================  ==========================================================================
event                                              meaning
=================================================  ==========================================================================
write_data_before_address                          a W beat accepted before its AW (the master may never do this)
write_bursts_outstanding_16                        16 write bursts open at once
write_burst_cut_at_512                             a burst shorter than 16 beats ending on a 512-byte boundary
write_strobe_partial                               a W beat with a partial strobe
write_error_response, read_error_response          a B or R response with SLVERR or DECERR
completion_stalled                                 a completion waiting for TREADY
tag_reused_next_cycle                              a header accepted the cycle after its tag's completion
duplicate_dropped, duplicate_at_completion         a duplicate header dropped, and one accepted in the cycle its tag completes
abort_idle_tag                                     an abort of a tag that is not active
abort_path_parser, _fast, _soft, _encode           ABORTED reported by each stage
abort_after_writes                                 ABORTED or TIMEOUT after some of the job's bytes were written
abort_lost_to_completion                           an abort that reached the tag after its completion was queued
timeout                                            a TIMEOUT completion
reset_with_writes_outstanding, _reads_outstanding  reset with write or read bursts open
reset_with_frame_open                              reset inside a command frame
qchannel_accept, qchannel_deny                     each Q-channel answer
stop_cut_an_enable, stop_cut_engine_enable         a Q-channel accept that turned off an enable still in its idle delay
token_granted                                      a soft token granted
=================================================  ==========================================================================

Two top-level tests were written for bins that no CI test aims at: ``timeout_stages`` (TIMEOUT in the fast path's output pass and in the encoder before and during its reads) and ``small_codes`` (three-column codes at Z = 32 and Z = 48 on every path, and soft and fallback words stopped at each soft stage), both described with the directed and soft tests. Both are in the directed and soft groups of ``make test``. ``make coverage`` counts every bin over all CI tests, and the bins it leaves at zero are listed under Code coverage with their reasons.

Code coverage
-------------

``make coverage`` rebuilds every simulation model under ``build/cov`` with Verilator line coverage (``--coverage-line``, which also gives the branch points of every if, else and case item) and user coverage (``--coverage-user``), runs the simulation targets of ``make test`` there (all but ``test-model`` and ``test-galois``, which simulate no RTL), merges the data files with ``verilator_coverage`` and prints the figures with ``dv/cov/cov_report.py``. It runs in CI as a phase of its own. Every model writes its data from a final block that ``dv/cov/cov_dump.sv`` binds to each testbench top, into a file named after the model, test and seed.

The top model registers about 27,000 coverage points. Verilator puts their setup into one function, and that file alone took most of an hour to compile at -O1. Coverage builds therefore split the generated functions and files (``--output-split 4000 --output-split-cfuncs 1000``). The cold files, which hold construction and the coverage setup, are compiled at -O0 as in every build, and the evaluation code at -O1. The lane libraries are built with coverage too, so the check-node, v2c and variable-node lanes count in the top model and in the scheduler testbench. The top and scheduler models are built first, because make would otherwise start the small unit builds ahead of them, and the test targets then run ``COV_PAR`` at a time (3 by default) with ``COV_SIM_PAR`` simulations each (2 by default).

A line of ``rtl/<unit>`` counts when it lies in a line or branch point of Verilator, and it is hit when any point that holds it was hit in any instance of any model by any test. Branch points are merged the same way by their source position. Bound checkers (``*_chk.sv``) and the RAM macro mappings (``bgn_ram_1p_macro.v``, ``bgn_ram_1r1w_macro.v`` and their tiling functions in ``bgn_ram_tiling.vh``, which only synthesis and ``test-ramtile`` read) are left out. Toggle and expression coverage are not measured.

The report fails when a test or seed of ``make test`` has no data file, when a line of the merged data cannot be parsed, when an uncovered line is in neither table below, when a line of the table of unreachable lines lies in no unhit line or branch point, and when a unit is below 90% of its reachable lines or branch points. The tables give line numbers, so an edit that moves the lines of a listed row must move the row too, and the report names a row that was left behind. Lines in the table of unreachable lines, and branch points that lie only on such lines, are taken out of the bar. Lines in the table of open lines are reachable and still lack a test, so they stay in the bar and the report prints them.

Results
~~~~~~~

The figures below are those of the coverage phase of the CI run on two cores (``taskset -c 0,1``) on commit 0625ebe, whose RTL and tests are those of the release. All 102 data files were written and every run passed, the three random seeds of ``make test`` at 35% of their frames as in CI. The phase took 2,540 s beside the test and mutant phases of the same run.

=======  ===========  ======  ===========  ===========  ===========  =========  ===========  ===========
unit     lines hit    line %  unreachable  reachable %  branches     branch %   unreachable  reachable %
=======  ===========  ======  ===========  ===========  ===========  =========  ===========  ===========
cmd      350 of 350   100.0   0            100.0        114 of 114   100.0      0            100.0
cnu      210 of 210   100.0   0            100.0        84 of 84     100.0      0            100.0
common   89 of 128    69.5    39           100.0        48 of 56     85.7       8            100.0
dma      350 of 350   100.0   0            100.0        162 of 162   100.0      0            100.0
enc      488 of 490   99.6    2            100.0        223 of 224   99.6       1            100.0
hdd      347 of 349   99.4    2            100.0        128 of 128   100.0      0            100.0
llr      91 of 139    65.5    48           100.0        14 of 24     58.3       10           100.0
pwr      48 of 48     100.0   0            100.0        18 of 18     100.0      0            100.0
reg      393 of 393   100.0   0            100.0        119 of 120   99.2       1            100.0
sch      762 of 777   98.1    15           100.0        266 of 270   98.5       4            100.0
syn      90 of 90     100.0   0            100.0        28 of 28     100.0      0            100.0
=======  ===========  ======  ===========  ===========  ===========  =========  ===========  ===========

Every unit meets 90% of its reachable lines and branch points. Common and llr are low before the exclusions because Verilator gives line and branch points to constant functions, which run only at elaboration. ``rtl/top/bgn_top.v`` holds only instances and continuous assignments, which carry no line points, so it has no row. Of the 136 testbench bins 134 were hit, among them the four layer_stop bins, and the two left (backpressure.b and event.write_data_before_address) cannot be reached (see Cover holes). All five cover properties of the check-node lane checker were hit (c_held_back 35,248 times, c_seed_from_store 2,144 times).

Unreachable lines
~~~~~~~~~~~~~~~~~

=============================  ==========================================  =====================================================================================
file                           lines                                       reason
=============================  ==========================================  =====================================================================================
rtl/common/bgn_crc32c_256.v    17,19-31,34-35                              constant function beat_matrix, evaluated only at elaboration
rtl/common/bgn_gf_inv.v        12,15-23,25-27,30,34,36-43                  constant functions field_mul and inverse_table, evaluated only at elaboration
rtl/llr/bgn_llr_sym.v          28,30-37,45,48-58,60,68,70-78,173,175-189   constant functions cand_count, cand_pos, cand_table and incomparable_mask, evaluated only at elaboration
rtl/sch/bgn_sch_v2c_lane.v     35,37-42                                    constant function width_of, evaluated only at elaboration
rtl/sch/bgn_sch_vnu_lane.v     71,73-78                                    constant function width_of, evaluated only at elaboration
rtl/enc/bgn_enc_disp.v         396                                         default arm of a case that names every state
rtl/enc/bgn_enc_solve.v        377                                         default arm of a case that names every state
rtl/hdd/bgn_hdd.v              399                                         default arm of a case that names every state
rtl/hdd/bgn_hdd_out.v          190                                         default arm of a case that names every state
rtl/sch/bgn_sch_ctl.v          227                                         default arm of a case that names every state
rtl/enc/bgn_enc_disp.v         392                                         branch point: a dropped encode job that waits to write its record. The dispatcher is the only writer of the frame-order FIFO and takes a job only while the FIFO has room, and a dropped job has written no record before, so the record is taken in its first cycle
rtl/reg/bgn_reg_stats.v        104                                         saturation of a 32-bit statistics counter (branch point only); it needs 2^32 counts, and a write clears a counter but cannot preset it
=============================  ==========================================  =====================================================================================

Open lines
~~~~~~~~~~

The run left no reachable line or branch point without a test. The open lines of the run before it (the tracker's backlog of ignored aborts, since removed, and the two branch points below) are all gone.

Branch points closed by directed tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two branch points that the run before the one above left open are reached by directed tests, and the run above hits both. Each test reads its case from a probe and fails when the case does not occur, and every decode in it is checked against the model as in the other tests of its testbench.

=====================  ====  =========================================  ==================================================================================
file                   line  test                                       case
=====================  ====  =========================================  ==================================================================================
rtl/sch/bgn_sch_ctl.v  218   drain_wait (``make test-sch``)             branch point: the drain state entered while the decision writer still holds writes
rtl/dma/bgn_dma.v      369   write_queue_full (``make test-top-soft``)  branch point: a fast result with data ends its CRC pass while the write queue is full
=====================  ====  =========================================  ==================================================================================

Whether the first could happen was not settled before. A kill empties the decision queue at once, but a normal end reaches it when Z is not a multiple of 16 and many windows of the last check of the final layer wrap at Z. Each such window takes two slot writes, so the decision writer falls one cycle behind per window while the check's c2v messages leave the CNU, and the stop test (3 cycles) and the 16 flush cycles do not cover the 36 cycles of backlog of the code below. drain_wait uses an Nb = 36 staircase code at Z = 184 whose shifts put every window of the last group of each layer across Z (group 2 of layer 0 and group 4 of layer 1, from starting groups 3 and 5). Five codewords at one to four iterations, soft and fallback, with and without early stop, each waited 18 cycles in the drain state, and all their results and decisions matched the model. The testbench top reads the controller's state and the writer's idle flag through the hierarchy (``tb_drain_wait``).

The second needs a fast result with data at the end of its CRC pass while the two-entry write queue is full. A soft result cannot be the held one, because it starts its CRC pass only with the write queue empty and the DRAM stage idle, so a soft result must hold the DRAM stage instead. In write_queue_full a zero-iteration soft word holds it with AWREADY low, a fast word with data and a fast failure fill the queue behind it, and the next fast word with data stayed held for 239 cycles in all, until the queue moved after AWREADY returned. The test reads ``crc_held_seen`` of ``dv/top/tb_probe.sv``, a probe bound into bgn_top for the RTL top model only, and is described with the cover closure tests.

Cover holes
~~~~~~~~~~~

Two bins stay at zero, and neither can be reached:

==================================================  ===========================================================================================
bin                                                 reason
==================================================  ===========================================================================================
backpressure.b                                      the output path holds BREADY high whenever it is out of reset, and the DRAM model drops its responses in reset
event.write_data_before_address                     the output path opens a W burst only after its AW was accepted (bgn_dma_wr counts a W credit per accepted AW), even with AWREADY held low for 300 cycles and WREADY high (completion_races). The port would allow it, so the bin is kept
==================================================  ===========================================================================================

The bins that the cover closure tests were written for are all hit. In ``make coverage`` these tests reach them:

==================================================================  ===========================================================================
bin                                                                 tests
==================================================================  ===========================================================================
stop.abort.encode.before_read                                       encode_stop_queued, encode_abort_taken_in
stop.timeout.encode.before_read                                     encode_stop_queued, encode_timeout_taken_in
stop.abort.encode.reading                                           encode_stop_late
outcome.encode.ABORTED.parser, outcome.encode.TIMEOUT.parser        encode_stop_late (an encode frame with stray data beats stopped while it loads)
stop.abort.parser.queued, stop.timeout.parser.queued                encode_stop_late (the same frames)
outcome.soft.ABORTED.parser, outcome.soft.TIMEOUT.parser            soft_stop_loading
outcome.soft.DMA_ERROR.soft, outcome.hard.DMA_ERROR.soft            soft_stop_loading
outcome.soft.CODE_ERROR.parser, .LENGTH_ERROR.parser, .ERASED.soft  soft_decode, soft_short_outcomes
outcome.soft.UNCORRECTABLE_CRC.soft                                 soft_decode, soft_odd_codes, demap_ties, fallback, soft_short_outcomes
event.duplicate_at_completion, abort.apb.lost_to_completion         completion_races
event.write_bursts_outstanding_16                                   completion_races, random_traffic, random_reset
code.encode.nb36, dram_error.read.decerr                            encode_stop_late, random_traffic
==================================================================  ===========================================================================

The full-parity code with loop shift d = 0 (full_parity_loop_zero) is the only test that reaches lines 364-366 and 429-431 of ``bgn_enc_disp.v`` and the L = 1 arm of line 351 of ``bgn_enc_solve.v``. Two soft closure tests are likewise the only ones that reach their lines:

=======================  ==============================  =============================================================================
test                     lines                           case
=======================  ==============================  =============================================================================
soft_cut_in_plane_a      ``bgn_cmd_pool.v`` 186-187      deferred page release of a soft frame cut before the syndrome answer for its hard plane (count 8, as many as cut frames)
soft_kill_slot_wait      ``bgn_sch_ctl.v`` 194-195       soft job killed while it waits for an output slot
=======================  ==============================  =============================================================================

After the testbench took the stage of a stop at the edge where it landed, stop.abort.parser.queued and stop.timeout.parser.queued are reached only by encode frames with stray data beats (encode_stop_late). The testbench names the stage of an encode job by its reads, so a parser-path stop of such a frame counts as queued. For decode frames stop_at_last_beat shows that a stop landing at or after the last beat is reported by the fast path, so the parser holds no loaded decode job.

Two stage attributions are one edge or one sweep early, and stop_at_last_beat shows both as notes (``stop outside the stage cross``) that count no bin. An APB abort takes its stage at the edge where the write completes, one edge before the tag is marked, so an abort that completes in the cycle before the last beat can be reported by the fast path. A cycle limit takes its stage where the limit runs out, and the sweeper may land the timeout up to 32 cycles later, after the last beat. The interface specification allows either path in both cases.

First results
-------------

These results were taken on the first top, with the command unit, register file, power unit, fast path, syndrome unit, output path and encoder but before the soft engine joined ``rtl/bgn_top.f``. They are kept as a record. The figures of the release are in the README (Measured results).

- ``make test-top``: 21 of 21 tests pass, about 10 s of run time.
- ``make test-top-random``: 6 of 6 seeds pass, about 45 s of run time. Twelve further seeds of each random test were run once with ``+seed`` and passed.
- ``make test-top-encode``: 1 of 1 test passes.
- ``make perf-fast``: 665.7 cycles per codeword, which is 2.46 GB/s of 4,096-byte sectors at 400 MHz (target 819 cycles, 2.0 GB/s).
- ``make perf-power``: 9 of 9 tests pass. After the last port event of its work the encoder enable falls 15 edges later, the fast-path enable 9, the soft engine's 12 and the output path's 14 (limit 16). At one codeword per 819 cycles the soft engine is enabled in 1.90% of cycles, and in 6.46% at the full command rate.
- Of the soft group, soft_decode, first_touch, early_stop_layer0 and perf_soft were run once on a first build of the top with the soft engine and all four fail: no soft decode completes, and soft_decode stops on the scheduler checker's a_read_aligned assertion. The rest of ``make test-top-soft`` has not run. The model side of the soft tests was run alone: every targeted outcome is found within 60 draws on the default code and on the four odd codes, the stored layer 0 case stops after 3 iterations, and the tie table ties 4,262 of the 6,144 demapped vectors of the default code.
- The statistics check at the end of every test, including the SOFT_CYCLES bounds, passes in ``test-top`` and ``test-top-random`` on this top.
- One random run on an earlier version of the command unit stopped on its one-commit-per-cycle assertion after a LENGTH_ERROR frame (TLAST after 138 of 288 beats) met a fast-path completion. It did not recur on the current RTL with the same seed, whose stimulus has since changed.

Building the simulator takes about 6 minutes with two compile jobs.

Gate-level checks
-----------------

The synthesized netlist must start from X in Icarus and leave reset with every control output known. ``make gate`` runs this check per unit and lane (``make gate-<unit>``) on the netlist of ``make synth-<unit>``, synthesizing it first when it is missing. A netlist that exists is taken as it is, so after an RTL change the unit is synthesized again before its check means anything.

Each run simulates the netlist with the platform's own cell models (the ASAP7 Verilog with its primitive tables) and the RAM macro models of ``dv/gate/gate_macros.v`` behind the pin shells that the macro tiling test also uses (``dv/common/ram_macro_shells.v``). Those models follow the macro behaviour of the shared primitives note (section Macro tiling test), except that every word starts unknown, a write leaves the one-port read data unknown, and an unknown enable or address makes every word it could reach unknown. ``dv/gate/gate_tb.py`` writes the testbench from the ports of the netlist's top module:

* every flop and RAM word starts at X, and so do all inputs and ``rst_n`` for three cycles,
* ``rst_n`` is then low for five cycles with the inputs at zero, and rises just after a clock edge, as the synchronized reset of bgn_top does,
* 400 cycles of random inputs follow (200 for bgn_cnu_lane, bgn_hdd and bgn_dma, 100 for bgn_sch), each input drawn again with a probability of one in four per cycle, then a second reset in mid-traffic and half as many cycles again.

From the last cycle of the first reset to the end, every output listed for the unit in ``dv/gate/control_ports.txt`` is sampled at every falling clock edge, and one unknown bit fails the run. The list holds the valid, ready, enable, interrupt, Q-channel and token outputs of the interface specification's port table and the unit port tables, and the per-tag and per-page flags that other units take as control. It was written from those tables and the unit port lists, not from the netlists, and a listed port that the netlist lacks fails the run. Payload that a valid qualifies is not listed. The v2c and variable-node lanes have no reset and no control output, so their whole output must be known three cycles (SCH_V2C_LATENCY, SCH_VNU_LATENCY) after the inputs become known, and not a cycle later. bgn_sch holds its 32 lanes as black boxes and takes them as RTL in its run, because each lane is checked on its own netlist. The run prints, for each checked port, the number of cycles in which it was high, to show what the random traffic reached.

Random inputs break most unit contracts (a header may be followed by any beat, a check by any framing, a page freed that was never taken), and no such input may leave a control output unknown. bgn_dma takes random AXI B and R beats like any other input, because it drops every beat that no burst waits for (see the interface specification, section AXI4 responses). An earlier bgn_dma popped its burst FIFO on every B beat, and a B or R beat with no burst outstanding spread the FIFO's unwritten entry into ``dma_cpl_valid`` and ``dma_fast_end_valid`` within 240 cycles, so its check then answered its requests through a small AXI slave model. The one exception left is a response that bgn_cmd takes without a request of its own outstanding. bgn_cmd is in that position towards bgn_syn, bgn_hdd and bgn_dma. A syndrome answer or a page free for a page that holds no job reads that page's unwritten job record into the page pool, and made ``cmd_hdd_valid`` unknown 8 cycles after reset. Its check therefore answers only the pages it streamed, once and in order (``dv/gate/protocol_cmd.vh``), and holds ``hdd_pg_free_valid`` and ``dma_pg_free_mask`` low.

A framing flag (``cmd_col_first``, ``cmd_col_last``, and the first and last flags of the check-node ports) is checked only while its valid is high, because every consumer samples it only then. ``cmd_col_first`` and ``cmd_col_last`` come from gearbox flops without reset and are unknown in reset while ``cmd_col_valid`` is low.

The cells are the platform's models everywhere but in bgn_sch. Its Icarus build with those models passed 3 GB and was killed when the machine ran out of memory, so its run reads the cells as Yosys imports them from the Liberty files (as the top-level test does). Their flip-flops take an unknown reset as inactive, which does not matter here because ``rst_n`` is known from the first reset on. The build with the imported cells also reached 2.2 GB in its first 90 seconds and was stopped for the same reason, because most of that memory holds the 400,000 instances themselves. A later attempt with memory to spare held 3.4 GB for 23 minutes (19 minutes of processor time) without finishing the Icarus build and was stopped. The run with the imported cells was then left to finish. It took 1,605 s after a 746 s synthesis, with a peak of 4.2 GB, on two cores shared with a layout (make gate-sch).

The top-level test on the netlist is ``make gate-top``. It builds the top-level testbench under Verilator on the rest run of ``make synth-top`` (``$(BUILD)/synth-top-rest/netlist.v``, the units as hierarchy), with the lanes as their Verilated RTL libraries, the cells as Yosys imports them from the Liberty files and the same macro models, and runs ``correctable`` (seed_light_errors), eight hard jobs that decode on the fast path and complete, each checked against the model by the scoreboard. The soft and power groups read wires of the RTL and are not built into this model. ``make gate-top-mixed`` builds the same test on bgn_top from its RTL with the units of GATE_MIXED_UNITS as their own netlists, and while bgn_pwr and bgn_dma stand as RTL its model holds every group and the probe of bgn_dma.

Results
~~~~~~~

The units were synthesized for these runs with ``make synth-<unit>``, and each check ran alone with seed 1 on the shared machine. bgn_pwr, bgn_reg and bgn_cmd ran on commit 86ccf47, and the other units in runs recorded up to commit 9a55bb9. The run time is that of the Icarus build and simulation, without the synthesis.

================  ==========  ============  ==============  ====================================================
unit              cells       checked       run time        result
================  ==========  ============  ==============  ====================================================
bgn_pwr           145         9             0.4 s           pass
bgn_reg           21,920      7             14 s            pass
bgn_syn           129,961     2             245 s           pass
bgn_enc           262,626     6             69 s            pass
bgn_llr           205,040     1             636 s           pass
bgn_hdd           329,434     7             918 s           pass
bgn_cmd           125,169     21            41 s            pass, no frame reached the column stream
bgn_dma           519,985     17            133 s           pass (315 cycles, no write burst issued, 5.2 GB)
bgn_sch           395,119     13            475 s           pass (165 cycles, no soft job started, 4.3 GB)
bgn_cnu_lane      215,729     3             135 s           pass (200 cycles)
bgn_sch_v2c_lane  12,119      1 (whole)     23 s            pass, unknown one cycle before the latency
bgn_sch_vnu_lane  28,613      4 (whole)     36 s            pass
================  ==========  ============  ==============  ====================================================

Five units were synthesized and checked again on this release after changes to their RTL, with the same seed and traffic as before:

* bgn_reg, after it came to answer APB from registers, completing an access on its response register alone, to drive its die table port from a register, and to return zero for a statistics counter read in the cycle after its clear,
* bgn_cmd, after the tag tracker came to count every ignored abort, up to three a cycle,
* bgn_sch, after it came to copy the die table into bgn_llr one cycle after dispatch, from that register of bgn_reg (``sch_llr_cfg_load`` is now a flop output, high in 16 cycles of the run),
* bgn_dma, after it came to drop every B or R beat that no burst waits for, to end a read burst on its beat count and to resynchronize its read engine after an RLAST out of place, and with random B and R beats in place of the AXI slave model,
* bgn_enc, after its dispatch came to drop a job that is killed before its first read address, instead of reading its whole buffer.

Their earlier checks (67 s, 144 s, 1,605 s, 631 s for bgn_dma with the slave model, and 270 s) had run on netlists from before those changes. All five pass. In bgn_cmd again no random frame reached the column stream (``cmd_col_valid``, ``cmd_hdd_valid`` and ``cmd_sch_valid`` never high), and in bgn_sch again no soft job started (``sch_cnu_in_valid`` and ``sch_tok_req`` never high). In bgn_dma the random traffic issued read bursts (``m_axi_arvalid`` high in 41 cycles, ``dma_rd_data_valid`` in 63), but again no write burst (``m_axi_awvalid`` and ``m_axi_wvalid`` never high), so its random B beats all met a write side with nothing outstanding. Each command ran alone on two cores, beside a layout and other builds on the rest of the machine. Peak memory is that of the largest process. make gate-sch also needs the imported cells (``make synth-pwr`` and the Liberty import), which took 9 s before it.

=================  ===========  ===========  ==============================================
command            wall time    peak memory  result
=================  ===========  ===========  ==============================================
make synth-reg     19 s         0.3 GB       21,945 cells, 15 macros, slack +1,158.2 ps
make gate-reg      8 s          0.3 GB       pass, 615 cycles, 0 unknown samples
make synth-cmd     60 s         1.0 GB       124,880 cells, 144 macros, slack +970.9 ps
make gate-cmd      31 s         1.4 GB       pass, 615 cycles, 0 unknown samples
make synth-sch     285 s        3.2 GB       395,119 cells, 659 macros, slack +935.0 ps
make gate-sch      475 s        4.3 GB       pass, 165 cycles, 0 unknown samples
make synth-dma     302 s        3.5 GB       519,985 cells, 84 macros, slack +1,017.8 ps
make gate-dma      133 s        5.2 GB       pass, 315 cycles, 0 unknown samples
make synth-enc     268 s        1.7 GB       262,626 cells, 4 macros, slack +1,005.0 ps
make gate-enc      69 s         2.7 GB       pass, 615 cycles, 0 unknown samples
=================  ===========  ===========  ==============================================

The four gated clocks of bgn_pwr are listed as clocks and sampled while ``clk`` is high, where each shows the enable that its gate latched. While ``clk`` is low a gated clock is low whatever its enable. The check was shown to fail on three faults put into copies of the netlists: with the enable pin of the fast path's clock gate tied to X, bgn_pwr reports ``pwr_hdd_clk`` unknown from cycle 7 (322 unknown samples), bgn_pwr with the reset pins of its flip-flops tied high reports every control output unknown from the first reset on, and the v2c lane checked one cycle before its latency reports one unknown sample.

``make gate-top`` has not run. The netlist of a ``make synth-top-rest`` run on this release holds 1,995,755 cells without the lanes (bgn_dma 517,590, bgn_sch 399,013, bgn_hdd 328,855, bgn_enc 264,095, bgn_llr 209,209, bgn_syn 129,782, bgn_cmd 124,914, bgn_reg 22,115). Verilator took about 19 KB per cell to read bgn_reg's netlist with the imported cells, so the whole netlist would need about 38 GB, and Icarus about 4 KB per cell, about 8 GB, on a machine of 24 GB that other runs share.

``make gate-top-mixed`` has run instead, first with bgn_reg and bgn_pwr as netlists and then with bgn_cmd added. The units were synthesized for it on this release, before bgn_reg answered APB from registers and before the tracker counted every ignored abort, and every other unit and all the lanes stood as RTL. Both runs passed with 3,470 cycles, and the scoreboard matched all eight completions against the model. So the register file, the clock gates and the command front end carried a top-level test as gates at full size. The Verilated model is two-state and its flip-flops start at random values (``+verilator+rand+reset+2``), so this test shows that the netlists work, and unknown values after reset are left to the Icarus checks above.

The runs below used four cores (JOBS=4) beside a layout on the other four. Wall time counts the synthesis of the listed units and every other step that the make run found out of date, the Verilated build included. Peak memory is given for the largest process and for the run as a whole, sampled every 5 seconds.

==========================================================  =======  ====================  =========  ===============  ===================================
command                                                     cells    result                wall time  Verilated build  peak memory
==========================================================  =======  ====================  =========  ===============  ===================================
make gate-top-mixed GATE_MIXED_UNITS="reg pwr"              22,374   pass                  534 s      364 s            2.1 GB (one compile), 5.8 GB in all
make gate-top-mixed GATE_MIXED_UNITS="reg pwr cmd"          147,160  pass                  1,785 s    1,613 s          3.1 GB (Verilator), 6.4 GB in all
make gate-top-mixed GATE_MIXED_UNITS="reg pwr cmd"          146,967  pass (current RTL)    672 s      not timed        3.1 GB (largest process)
make gate-top-mixed GATE_MIXED_UNITS="reg pwr cmd syn hdd"  606,000  stopped in the build  2,912 s    not finished     5.4 GB (Verilator front end)
==========================================================  =======  ====================  =========  ===============  ===================================

In the first run, synth-reg took 51 s (22,232 cells), synth-pwr 9 s (142 cells) and the cell import 16 s. The front end of Verilator peaked at 1.7 GB, and the largest of the four C++ compile jobs at 2.0 GB. The test itself took 0.5 s. In the second run, synth-cmd took 170 s (124,786 cells, 0.9 GB) and was run on its own first, so its time is added to the 1,615 s of the make run. The front end of Verilator took about 20 minutes of the build, about 15 of them in one step at a steady 1.5 GB, and then rose to 3.1 GB. Its memory grew by about 12 KB per added cell, less than the 19 KB per cell estimated from bgn_reg, but its time grows faster than the cell count, so a larger set is bounded by time as well as memory. An earlier attempt with GATE_MIXED_UNITS = "reg pwr syn" (about 152,000 cells) was stopped for memory before its Verilated build.

The last two rows ran on two cores (``JOBS=2``, ``taskset -c 4,5``) with a placement and other runs on the other cores, and their wall time includes the synthesis of the listed units. With bgn_reg, bgn_pwr and bgn_cmd on the current RTL the test passed again, in 672 s. The run that added bgn_syn and bgn_hdd (about 606,000 cells of netlist) first failed to build, because the mixed build left out every file of a netlisted unit, among them the population count that bgn_dma also instantiates. It now leaves out only the file of each unit's top module. The second try was stopped after 2,912 s, still in Verilator's front end at 5.4 GB, to free its cores for a CI measurement. bgn_hdd, bgn_dma and the soft engine carried a top-level test as gates only in the reduced runs below, and bgn_syn and bgn_enc also in the full-size runs at the end of this section.

Options of ``make gate-top-mixed``, all off by default:

* GATE_MIXED_LANES names lanes (``cnu_lane``, ``sch_v2c_lane``, ``sch_vnu_lane``) whose netlist stands in all sixteen instances.
* GATE_MIXED_LIBRARIES names listed units (not bgn_sch, whose netlist holds the lanes as black boxes) that are Verilated on their own as libraries, like the lanes.
* GATE_REDUCED=1 builds the RTL, the lane libraries and the netlists with BGN_REDUCED, takes each unit netlist from ``make synth-<unit>-reduced`` and runs the test with ``+code_table=`` and the reduced code (``dv/tests/cases/reduced_code.txt``), whose expected values come from the model like those of any other code.
* GATE_TOP_TEST is a list of ``test:seed`` pairs, run one after another on the same model (by default ``correctable:seed_light_errors``). The target fails if any of them fails.
* GATE_VERILATOR_FLAGS passes options to Verilator.
* GATE_TOP_ARGS passes plusargs to every test of the list (for example ``+length=17``, which sends 20 frames of ``random_soft``).

Every netlist is first flattened by Yosys onto the imported cells. Verilator's inlining step had spent over 35 minutes on the netlist of bgn_cnu_lane, and after the flattening the lane library took about 2 minutes in Verilator and 3 in compilation, at up to 3.3 GB for the flattening of a 200,000-cell netlist. A netlist has no parameters, but bgn_top sets ``USER_W`` of bgn_llr (to its default of 8). When a netlist is flattened, slang elaborates the unit's top module alone with the defines of its synthesis run, and ``dv/gate/gate_params.py`` declares every parameter that the module takes from outside in the flat netlist (and in the stub of a unit library) with that value, together with a ``$fatal`` in a generate branch for any other value. The mixed build makes that ``$fatal`` an error (``-Werror-USERFATAL``), so an override that equals the synthesized value builds and any other stops the build with the parameter's name. bgn_llr is the only unit with such a parameter. With the reduced bgn_llr library, a wrapper that sets ``USER_W`` to 8 passes Verilator's lint and one that sets 4 fails with the message of the check.

The runs of this release used two cores beside layouts and other builds, from copies of commit 48df58b:

* ``make gate-top-mixed GATE_MIXED_UNITS="pwr reg" GATE_MIXED_LANES="sch_v2c_lane sch_vnu_lane"`` passes (3,470 cycles, 8 of 8 completions matched, 6 min 41 s, 4.0 GB for the run as a whole).
* ``make gate-top-mixed GATE_MIXED_UNITS="llr" GATE_MIXED_LIBRARIES="llr" GATE_MIXED_LANES="cnu_lane"`` passes only with a Verilator waiver of bgn_llr's ``USER_W`` pin given on the command line (3 min 31 s with the libraries already built, 3.2 GB). Without it the build stops on the pin.
* On both models ``soft_short_outcomes``, ``soft_table_floor``, ``full_parity_loop_zero`` and ``random_soft`` (seed_soft_mix, 20 frames) also pass. ``correctable`` alone decodes every job on the fast path at full size, so it does not exercise the soft engine.
* bgn_syn, bgn_hdd, bgn_dma, bgn_enc and bgn_sch did not run as netlists in those runs.

The reduced configuration then ran with every unit not yet run as a netlist, each synthesized with ``make synth-<unit>-reduced`` (BGN_REDUCED, largest circulant 32) and tested on the reduced code with the rest of bgn_top as reduced RTL. Each run also ran ``soft_short_outcomes`` (seed_one_iteration), whose seven jobs include soft decodes, erased and wrong soft words and a fallback that ends REREAD on the soft path, because ``correctable`` decodes every job on the fast path at full size. The netlists were synthesized on commit ad0f1e2 with the width renaming of bgn_dma and the size header that commit f7a7165 holds (the same widths at both sizes), and the tests took code 0 from ``+code_table`` through testbench edits that were in the tree and not yet committed. Every run used two cores (``taskset -c 6,7``, JOBS=2) beside layouts. Wall time counts the flattening, the reduced lane and unit libraries and the Verilated build, and peak memory is that of the largest process (``/usr/bin/time -v``).

==================================================================================  ========  ==================================  =========  ===========
command (all with GATE_REDUCED=1 and GATE_TOP_TEST as above)                        cells     result                              wall time  peak memory
==================================================================================  ========  ==================================  =========  ===========
``GATE_MIXED_UNITS="syn hdd"``                                                      69,150    both pass                           185 s      1.1 GB
``GATE_MIXED_UNITS=sch GATE_MIXED_LANES="sch_v2c_lane sch_vnu_lane"``               375,088   both pass                           826 s      7.0 GB
``GATE_MIXED_UNITS="dma enc cmd llr" GATE_MIXED_LIBRARIES=llr``                     449,084   both pass, no waiver of ``USER_W``  831 s      3.3 GB
==================================================================================  ========  ==================================  =========  ===========

In every run ``correctable`` passed with 5,546 cycles and 8 of 8 completions matched against the model, and ``soft_short_outcomes`` with 2,484 cycles and its 7 completions matched and as the test expects. The cells are those of the unit netlists (bgn_syn 23,442, bgn_hdd 45,708, bgn_sch 334,356 with its lanes as black boxes, bgn_dma 122,988, bgn_enc 67,788, bgn_cmd 53,268, bgn_llr 205,040), and the v2c lane (12,119) and the variable-node lane (28,613) each stand in all sixteen instances. The reduced syntheses took 22 s to 64 s each at up to 0.9 GB, but bgn_sch 210 s at 2.5 GB and bgn_llr 596 s at 3.4 GB.

So every unit and the v2c and variable-node lanes have passed ``correctable`` as netlists, bgn_syn, bgn_hdd, bgn_dma, bgn_enc, bgn_cmd, bgn_sch and bgn_llr at the reduced size only, and bgn_cnu_lane at full size only and with the command-line waiver of the earlier run. No netlist failed a test.

The full-size netlists of bgn_syn and bgn_enc then ran on commit 0a2aab4, one unit at a time, with the rest of bgn_top as full-size RTL and ``GATE_TOP_TEST="correctable:seed_light_errors soft_short_outcomes:seed_one_iteration"``. Each make command ran alone with JOBS=2, beside a whole-instance synthesis, layouts and other builds. The wall time counts the unit's synthesis, the flattening, the Verilated build and both tests. bgn_syn was synthesized by its own ``make synth-syn`` just before, and its time is added. The reference model, the RTL lane libraries and the cell import were built beforehand (2 min, 0.5 GB) and are not counted. Peak memory is that of the largest process (``/usr/bin/time -v``).

==================================================  ========  ==========  ============  =========  ===========
command                                             cells     result      synthesis     wall time  peak memory
==================================================  ========  ==========  ============  =========  ===========
``make gate-top-mixed GATE_MIXED_UNITS=syn``        129,905   both pass   200 s         840 s      3.0 GB
``make gate-top-mixed GATE_MIXED_UNITS=enc``        262,912   both pass   524 s         1,651 s    3.5 GB
==================================================  ========  ==========  ============  =========  ===========

In both runs ``correctable`` passed with 3,470 cycles and 8 of 8 completions matched against the model, and ``soft_short_outcomes`` with 7,191 cycles and its 7 completions as the test expects. At full size that test takes the soft engine through a fallback, an erased page and soft decodes, so the netlist of bgn_syn carried the erased-page count and the incremental syndrome as well as the stream syndrome and the CRC. Neither test sends an encode job, so the run with bgn_enc shows only that its netlist leaves reset, stays idle and does not disturb the decode paths. The earlier reduced run of bgn_enc had the same limit.

That left bgn_cmd at full size on an older commit only, and bgn_hdd, bgn_dma and bgn_sch at the reduced size only. The runs below took every unit and lane at full size on one commit.

The full-size netlists of bgn_sch with its v2c and variable-node lanes, of bgn_cnu_lane and of bgn_llr then ran on commit 014083c in two builds, each with JOBS=2 beside layouts and another netlist run:

* ``make gate-top-mixed GATE_MIXED_UNITS=sch GATE_MIXED_LANES="sch_v2c_lane sch_vnu_lane"``,
* ``make gate-top-mixed GATE_MIXED_UNITS=llr GATE_MIXED_LIBRARIES=llr GATE_MIXED_LANES=cnu_lane``, with no waiver of ``USER_W``.

Both took ``GATE_VERILATOR_FLAGS=-fno-dfg``, ``GATE_TOP_ARGS=+length=17`` and four tests: ``correctable`` (seed_light_errors, 3,470 cycles, 8 completions), ``soft_short_outcomes`` (seed_one_iteration, 7,191 cycles, 7 completions), ``soft_table_floor`` (seed_table_at_minus_32, 11,567 cycles, three soft decodes that end OK_SOFT) and ``random_soft`` (seed_soft_mix, 20 frames, 41,905 cycles, 19 completions). Every completion matched the model. The wall time counts the synthesis of the unit, the flattening, the libraries, the Verilated build and the tests, and peak memory is that of the largest process.

================  =======  ====  ==============  ========  =======================  =======================
unit              commit   size  tests           result    wall time                peak memory
================  =======  ====  ==============  ========  =======================  =======================
bgn_sch           014083c  full  the four above  all pass  1,286 s                  5.7 GB (flattening)
bgn_sch_v2c_lane  014083c  full  the four above  all pass  in the bgn_sch run       in the bgn_sch run
bgn_sch_vnu_lane  014083c  full  the four above  all pass  in the bgn_sch run       in the bgn_sch run
bgn_cnu_lane      014083c  full  the four above  all pass  1,728 s                  3.2 GB (synth-llr)
bgn_llr           014083c  full  the four above  all pass  in the bgn_cnu_lane run  in the bgn_cnu_lane run
================  =======  ====  ==============  ========  =======================  =======================

The bgn_sch run took 307 s for synth-sch (2.9 GB), 52 s for the two lane syntheses, 160 s for the flattening and the lane libraries, and 767 s for the Verilated build (3.9 GB) and the tests (45 s of simulation). The bgn_cnu_lane and bgn_llr run took 192 s for synth-cnu (1.6 GB), 526 s for synth-llr, and 1,010 s for the make run in two attempts, whose largest process held 2.7 GB. Its simulation took 113 s, because sixteen netlists of the lane run in every cycle.

Two changes to ``dv/gate/gate.mk`` made the full-size bgn_sch fit in 6 GB beside the layouts that share the machine. Its flattening stopped at 6.1 GB, so the source attributes, the names inside each cell and the scope records of flatten are now dropped before it, which brought the flattening to 5.8 GB. Verilator then held 4.8 GB of its own through the C++ build that it runs itself, which took the build past 6 GB with two compile jobs, so the top-level model now compiles its C++ in a separate make step. ``-fno-dfg`` took the front end of Verilator from 4.8 GB to 3.9 GB. One attempt of each run was also stopped when the machine fell below 2 GB free beside a layout. The times count every step once, in the attempt in which it finished, and leave out the work lost in the stopped attempts.

Before these runs the v2c and variable-node lanes had last run at full size on commit 48df58b, and bgn_llr on 48df58b only with the command-line waiver. Since 48df58b the sources of the two lanes and ``bgn_gf_mul.v`` are unchanged, but ``bgn_defs.vh`` and ``bgn_size.vh``, which they read, changed in 9d817fb (BGN_LANES and BGN_BANK_ADDR_W taken from the size header, with the same values), and ``bgn_llr_sym.v`` took its entry count and widths from the size header in the same commit. All three were therefore run again above. Their reduced runs were on ad0f1e2 with the size header of f7a7165 in the tree. Since f7a7165 only a comment in ``bgn_ram_tiling.vh`` has changed in ``rtl/include``, and none of the three reads that file, so their RTL is unchanged since f7a7165 as far as that tree held the whole commit. The reduced bgn_sch run came before its decision queue moved into a RAM (96d4220), and the full-size run above is the first on the queue RAM. bgn_cnu_lane at four message entries (BGN_REDUCED_NM) was not run, because the full size fitted. bgn_top lints with that define, but the top-level model and its expected outcomes are built for 16 entries only.

The other units ran on commit 014083c too, one make command at a time with JOBS=2 on two cores (``taskset``), from a checkout of that commit, beside layouts and the runs above. Every run took ``correctable`` (seed_light_errors) and ``soft_short_outcomes`` (seed_one_iteration), and the run of bgn_enc also took ``encode`` (seed_encode_stream). The wall time counts the unit's synthesis, the flattening, the libraries, the Verilated build and the tests. Peak memory is that of the largest process (``/usr/bin/time -v``) and, in parentheses, of the run as a whole, sampled every 5 seconds. The reference model, the RTL lane libraries, synth-pwr and the cell import were built first (54 s, 0.5 GB) and are not counted.

=======  =======  =======  ========================================  =======  ======================================  ============  ===============
unit     commit   size     tests                                     cells    result                                  wall time     peak memory
=======  =======  =======  ========================================  =======  ======================================  ============  ===============
bgn_enc  014083c  full     correctable, encode, soft_short_outcomes  262,912  all three pass                          853 s         3.4 GB (5.3 GB)
bgn_hdd  014083c  full     correctable, soft_short_outcomes          329,434  both pass                               1,535 s       3.1 GB (5.8 GB)
bgn_dma  014083c  reduced  correctable, soft_short_outcomes          122,988  both pass                               304 s         1.5 GB (1.9 GB)
bgn_dma  014083c  full     correctable, soft_short_outcomes          520,068  both pass                               2,132 s       5.5 GB
bgn_cmd  014083c  full     correctable, soft_short_outcomes          124,856  both pass                               492 s         2.2 GB (4.5 GB)
bgn_syn  014083c  full     correctable, soft_short_outcomes          129,905  both pass                               452 s         2.9 GB (5.1 GB)
bgn_reg  014083c  full     correctable, soft_short_outcomes          21,945   both pass                               261 s         1.6 GB (2.2 GB)
bgn_pwr  014083c  full     correctable, soft_short_outcomes          142      both pass, RTL unchanged since 48df58b  with bgn_reg  with bgn_reg
=======  =======  =======  ========================================  =======  ======================================  ============  ===============

The commands were ``make gate-top-mixed GATE_MIXED_UNITS=<unit>``, with ``GATE_MIXED_LIBRARIES=hdd`` for bgn_hdd, ``GATE_REDUCED=1`` for bgn_dma and ``GATE_MIXED_UNITS="pwr reg"`` for the last two rows. ``correctable`` passed with 3,470 cycles and 8 completions at full size and 5,546 cycles at the reduced size, and ``soft_short_outcomes`` with 7,191 cycles and 7 completions at full size and 2,484 cycles at the reduced size, every completion matched against the model.

``encode`` sends three encode jobs on the default code and two on a seven-column code at Z = 37 with full parity, one more on the default code with a read error, and an encode header with data and one on an invalid code. The scoreboard compares every frame bit for bit with the model's codeword. All five good frames matched, the read error ended DMA_ERROR and the two bad headers LENGTH_ERROR and CODE_ERROR, and the five codewords then decoded on the fast path in zero iterations. So the netlist of bgn_enc has now encoded in a top-level test. The test is in the soft group's file, which reads the clock enables of bgn_pwr and the probe of bgn_dma, so the mixed model holds every group and the probe only while both units stand as RTL.

bgn_hdd was built in three steps. synth-hdd took 369 s at 2.0 GB. The first make run flattened the netlist and Verilated the library, and was stopped at 6.0 GB when two compile jobs ran beside the front end of Verilator, which stays resident through the build it runs itself (410 s). The library was then built alone with JOBS=1 (630 s, 5.8 GB), and the top-level model and the tests with JOBS=2 (126 s, 2.6 GB). bgn_reg took two attempts. The first (131 s, synth-reg and the Verilated build) was stopped in its C++ build when the machine fell below 2 GB free, and the second compiled and ran the tests (130 s). Both times are counted.

bgn_dma's first full-size attempt was stopped for memory. synth-dma took 337 s at 3.3 GB (520,068 cells), and its flattening had reached 4.6 GB after 81 s when it was stopped because the machine fell below 2 GB free. The reduced netlist passed first, synthesized with ``make synth-dma-reduced`` in the same run (69 s). The full-size netlist then passed with the lighter flattening and the separate C++ build described above, on the RTL and the netlist of commit 014083c with the gate.mk of commit dc2d2ce (``make gate-top-mixed GATE_MIXED_UNITS=dma GATE_MIXED_LIBRARIES=dma JOBS=1 GATE_VERILATOR_FLAGS=-fno-dfg``, the same two tests, 3,470 cycles and 8 completions, 7,191 cycles and 7 completions). The make run took 2,132 s for the flattening, the library, the top model and the tests, with one compile job on four cores beside a CI run, and 5.5 GB in its largest process.

Before these runs bgn_pwr and bgn_reg had last run as netlists on commit 48df58b, bgn_syn on 0a2aab4, and bgn_cmd at full size on the RTL of commit c6c2e9d and reduced on ad0f1e2. ``git log`` over the RTL files of each unit and the include files they read shows no change to bgn_pwr since 48df58b. bgn_reg, bgn_cmd and bgn_syn read ``bgn_defs.vh`` and ``bgn_size.vh``, which changed in 9d817fb with the same values, and bgn_reg and bgn_cmd also changed in 80dea88 (named widths) and b8f1380 (comments), so those three were run again. bgn_pwr ran beside bgn_reg on the same commit.

After commit 014083c the naming of record widths (commits 1aa218e and f9a4c8e) elaborates to the same logic in every unit and lane, checked by comparing the RTLIL of each unit before and after without source attributes (new localparams aside). Three later commits changed logic: the VERSION register of bgn_reg (63a8759), the soft-queue pick of bgn_cmd_pool (27931c6) and the Q-channel reset and ``qactive`` of bgn_pwr (611e590). Those three units ran again on commit 86ccf47, from a checkout of that commit with its unit netlists, with JOBS=3 and after the whole-instance synthesis had ended:

=======  =======  ========================================  =======  =========  ============  ===============
unit     commit   tests                                     cells    result     wall time     peak memory
=======  =======  ========================================  =======  =========  ============  ===============
bgn_cmd  86ccf47  correctable, soft_short_outcomes          125,169  both pass  417 s         2.3 GB (2.6 GB)
bgn_reg  86ccf47  correctable, soft_short_outcomes          21,920   both pass  205 s         1.7 GB (2.1 GB)
bgn_pwr  86ccf47  correctable, soft_short_outcomes          145      both pass  with bgn_reg  with bgn_reg
=======  =======  ========================================  =======  =========  ============  ===============

The wall time counts the flattening, the lane libraries, the reference model, the Verilated build and the tests, but not the unit synthesis. bgn_pwr and bgn_reg ran together (``GATE_MIXED_UNITS="pwr reg"``), and bgn_cmd alone. With bgn_pwr as a netlist the model leaves out the power and soft groups, so the Q-channel tests of the power group, the four stopped-clock and reset tests among them, have not run on its netlist. The checks of QACCEPTn, QDENY, TREADY and QACTIVE at every reset and request are part of every test, so they have. On commit 0767fde, whose RTL is that of 86ccf47, the netlists of bgn_pwr and bgn_reg also passed ``reset_mid_traffic`` (seed_reset_writes, 3,591 cycles, 5 completions, a header offered through a reset and taken at E3) beside the two tests above, in 208 s at 1.7 GB.

CI and regression
-----------------

CI runs ``.ci/run`` on a clean clone. It installs the apt and pip packages it uses and builds the top model first, with ``make lint``, ``make elab`` and ``make prove`` beside it. Once the top model is built, ``make test``, ``make mutants`` and ``make coverage`` run side by side, because every phase is bound by processor time and the mutant copies take the lane and reference model libraries from the main build. Coverage builds its own models under ``build/cov``. The run ends with a line ``N passed, N failed`` over the seven phases (the top model counts as one), and a phase that did not run counts as failed. The job counts come from ``nproc``, which follows the affinity mask, so a run under ``taskset`` sizes itself to its cores. Test and coverage use half the cores each and the mutant copies three quarters, but never fewer than two make jobs each. The top model is built first with a compile job per core, and every later model compiles with two jobs. The wall and processor time of each phase is printed at the end and kept in ``build/ci``.

The run must finish in under 100 minutes on two cores and under 30 minutes on eight.

Long random runs are in ``make regress`` instead, which is not part of CI. Every random test but random_soft_reset keeps its first seed in ``make test``, and the seeds differ only in their random stream, so every feature of the random traffic stays in CI. In ``make test`` the kept seeds of random_traffic, random_reset and random_soft send 35% of their frames (``TOP_LENGTH``, the plusarg ``+length``), at least 10, and ``make regress`` runs those three seeds again at full length. early_stop_each_layer runs 35% of its batches in ``make test``, at least 6, and ``make regress`` runs its other seed at full length:

=====================  ==================================================  ==============================================
test                   seeds in ``make regress``                           kept in ``make test``
=====================  ==================================================  ==============================================
random_traffic         seed_mixed_codes, seed_tag_churn, seed_abort_rain   seed_busy_ports (``make test-top-random``)
random_reset           seed_reset_drizzle                                  seed_reset_storm (``make test-top-random``)
random_soft            seed_soft_churn                                     seed_soft_mix (``make test-top-soft``)
random_soft_reset      seed_soft_reset_rain                                reset_soft (``make perf-power``) and first_touch (``make test-top-soft``) for resets around soft decodes, random_soft seed_soft_mix for soft traffic
early_stop_each_layer  seed_stop_mix                                       seed_stop_walk (``make test-top-soft``)
scheduler random       every seed of ``make test-sch-long``                the directed scheduler tests (``make test-sch``)
=====================  ==================================================  ==============================================

``make regress`` fails on a seed that no group lists.

At full size, lint and elab each check a module once at the parameters it has in bgn_top. Every unit and lane sits in bgn_top at its default parameters, so ``make lint`` has one build of the top, which reads each of them with its own sources, and a build of each shared primitive at its defaults. The units have no full-size lint build of their own, and no full-size elab run of their own either, because the top's elab flattens them with the same checks. The lanes are black boxes in the top's elab and are elaborated alone.

Both targets also check the reduced configuration. bgn_top, bgn_cmd, bgn_syn, bgn_hdd, bgn_dma, bgn_enc and bgn_sch are each linted and elaborated from ``rtl/bgn_top_reduced.f`` (BGN_REDUCED), with the lanes as black boxes as in the full-size top. bgn_cnu_lane and bgn_cnu are linted from ``rtl/cnu/cnu_reduced.f`` (BGN_REDUCED_NM), and the lane is elaborated from it.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of the tree and runs the row's test there. The rows of the top-level and scheduler testbenches (``MUTANT_SHARED``, by default ``test-top-named`` and ``test-sch``) share one copy per test target, so that the model is Verilated and compiled once for all of its rows. The rows of the small unit testbenches take a copy each, because a unit testbench with every fault of its rows took longer to build than their own copies from the ccache. In that copy ``dv/mutants/schemata.py`` puts the fault of each row into its own copy of the module that holds the line (``bgn_reg__M17``), renames the unchanged module (``bgn_reg__base``) and adds a selector module under the original name. The selector holds every copy and takes its outputs from the copy that the plusarg ``+bgn_mutant=<row>`` names, or from the base when the plusarg names none of them. It drives every input of the copies that it does not select to zero, so that they sit in reset with no clock and their checkers stay quiet. Each bind of the module is repeated for every copy, so that the selected copy carries its own bound checker, and the signals that a checker or the testbench reads through the hierarchy are taken from the selected copy.

A group's model is built once (``make model-<target>``). Each distinct test of the group then runs with no fault selected and must pass, and every row runs its test with its own plusarg. A run takes hard links of the built copy, so that runs side by side keep their logs apart and nothing is rebuilt. A group whose copy does not build falls back to one copy per row, each with its own build, as every row ran before. The groups and then the runs go in parallel (``MUTANT_JOBS``, half the cores by default). The reference model library is copied from the main build rather than rebuilt, and so are the lane libraries with their stubs. A copy rebuilds a lane library only when one of its rows touches the lane sources.

The last column of a row names a make target, optionally followed by make variable settings. A top-level row can name single tests, for example ``test-top-named TOP_TESTS=registers,abort_stages``, which runs those tests with every seed that their groups list. A name that no group lists fails the run. Every simulation run of the Makefile passes ``MUTANT_ARGS`` to its model, which is empty outside the mutant copies.

The verdicts are:

=====================  ==========================================================================================
verdict                meaning
=====================  ==========================================================================================
killed                 the model built and the test then failed on a check (model mismatch, assertion, watchdog)
SURVIVED               the test passed, failed without a reported check, or hit its wall-clock limit
does not build         the mutant broke the build of its own copy, which is never counted as a kill
line gone              the old text is no longer at its line and does not occur exactly once in the file
not run                the group's copy failed one of its tests with no fault selected
=====================  ==========================================================================================

A line moved by later edits is followed when its old text occurs exactly once in the file. The run fails on any survivor that is not waived in ``dv/mutants/waivers.tsv``, on more than two waivers, and on any row that did not run.

Later edits moved the lines of most rows. The named widths of the reduced configuration and of the size header moved rows in most units, and the VERSION register moved M17, M18, M51, M52 and M59 in bgn_reg. The rows now carry the new line numbers, and each keeps the same fault on the same line. M02's old and new text also changed, because the step compare on its line now takes its width from BGN_NM_W.

Rows by feature
~~~~~~~~~~~~~~~

The table holds 60 rows. M01 to M34 were drawn (M19 has left the table, see below), and M35 to M61 were placed by feature. ``dv/mutants/draw.sh --at UNIT FILE LINE TEST`` appends a row for a chosen line and takes its fault from the same operator list as the draw, the first operator that applies. A chosen line may be a net declaration with an assignment, which the draw leaves out. ``dv/mutants/run.sh`` takes row ids as well as unit names (``dv/mutants/run.sh M41 M42``). A line that later edits only indent anew, for example by moving it into a generate block, is followed by its text without the leading blanks.

Each row runs against the cheapest test that should catch it. A scheduler row names one test of the scheduler testbench through ``SCH_TB_TESTS`` (``test-sch SCH_TB_TESTS=back_to_back``), and the datapath rows run the unit tests of the v2c former, the variable-node update and the syndrome tracker.

A row of the drawn part also moves to a unit testbench where one holds its line, because a unit testbench builds and runs in a fraction of the top model's time. M22 (the read engine's outstanding-burst count) runs against ``test-enc``, whose testbench holds bgn_dma_rd, instead of the top-level single_job_idle. With the fault the read engine's bound checker fails in the first phase of the encoder testbench (a_r_taken at cycle 409), because the beats owed no longer follow the bursts accepted.

The drawn scheduler rows M33 and M34 (the slot writer's wrap lane and its live-lane test) run only ``odd_codes``, whose codes have circulant sizes that are not multiples of 16. Both fail its model compare. M32, a waived survivor, still runs the whole scheduler testbench.

==========  ======================================================  ========================================
row         feature                                                 test
==========  ======================================================  ========================================
M35         scoreboard, second source group                         test-sch back_to_back
M36         scoreboard, group 0 after a wrap                        test-sch abort
M37         first touch in iteration 1                              test-sch layer_stop
M38         descending column order of layer 1                      test-sch layer_stop
M39, M40    stop test at a layer boundary                           test-sch layer_stop
M41         partial-group masking of the posterior write            test-sch abort
M42         second slot write of a wrapped window                   test-sch abort
M43         token handshake                                         test-sch token
M44         CNU flush at the end of a codeword                      test-sch back_to_back
M45         slot queue flush at a kill                              test-sch kill_sweep
M46         write-back gate at a kill                               test-sch layer_stop
M47         syndrome tracker zero test                              test-sch-syn
M48         demapper tie rule                                       test-llr
M49         fallback hand-over in the output path                   test-top-named fallback
M50         page hold of a fallback-enabled job                     test-top-named fallback
M51, M52    CTRL early-stop disable and fallback reset values       test-top-named registers
M53         two-port macro collision buffer                         test-ramtile-strict
M54, M55    v2c normalization and sort                              test-sch-v2c
M56, M57    variable-node merge and floor                           test-sch-vnu
M58         c2v increment clamp                                     test-sch-vnu
M59         VALID clear refused for a code in use                   test-top-named clear_race
M60         age order of pages waiting for the soft queue           test-top-named fallback_order
M61         loop shift sum of the loader brought back below Z       test-top-named parity_loop_orders
==========  ======================================================  ========================================

M19 left the table when its line was removed: the register unit now tests a code's busy state only in the wait state of a VALID clear, so the write check that M19 changed is gone. M59 was placed on the VALID clear in its place, and clear_race kills it.

M61 sits on the compare in ``bgn_reg_loader.v`` that brings the sum of the two shift differences of the parity loop back below Z. With the fault the sum is never reduced, so the loader walks k d mod Z with a wrong step, and at Z up to 128 it refuses only codes with g = 1. Random codes are always legal and the other loader tests refuse only codes with g = 1, so only parity_loop_orders loads a code that the model refuses for reason 9 with g != 1 and a sum past Z. The test fails at the first such load (Z = 63, cycle 1,369 of the make mutants run).

M31 moved with its line when the die table port of bgn_reg became a register: the scheduler now copies the table one cycle after dispatch, and the row sits on the register that delays that copy, with the same fault and test.

M29 and M30 sit in bgn_pwr. M30 changes ``||`` to ``&&`` in the update of ``pwr_active_q``, and its test is single_job_idle. M29 was drawn on the reset value of ``pwr_accept_n_q``. That line changed its text with the Q-channel reset, which holds QACCEPTn low through reset, and the row keeps the line with its constant flipped the other way (``s/1'b0/1'b1/``), so that the fault gives a QACCEPTn that is high through reset. Its test is qchannel_header. With its drawn text the row would be line gone and could leave the table, so keeping it is a decision, recorded here. A mutant is a deliberate fault applied to a copy of the tree, and the drawn line still holds the reset value of the same flop.

M35, M36 and M45 survived their first tests (layer_stop, back_to_back and abort). The first two are killed by the scoreboard assertion a_no_read_past_write in back_to_back and abort, and M45 by kill_sweep, a scheduler test that kills a Z = 40 job every 6 cycles from cycle 30 to 324 after its first page read, so that some kills land while the next layer's decisions wait in the slot queue for the syndrome test. Note that kill_sweep is not in the default test list of test-sch, so it runs only for M45 and in test-sch-reduced.

In the two-core CI run of this release (``taskset -c 6,7``, beside ``make test`` and ``make coverage``) the top-level group copy was built in 1,360 s and the scheduler group copy in 427 s (800 s and 257 s before coverage joined CI). The tests of their rows then took 0 s to 120 s each (the whole scheduler testbench for M32). The 27 rows with a copy of their own took 20 s to 286 s each, build and test. In the eight-core run without coverage the two group copies were built in 426 s and 182 s.

Collision buffer
~~~~~~~~~~~~~~~~

M53 puts back the fault that the collision buffer of bgn_ram_1r1w_macro removed: a read and a write of the same word reach a macro in one cycle. Only a macro build can reach that line, so ``make test-sch-macros`` builds the scheduler testbench with BGN_RAM_MACROS and the behavioural macro models of the tiling testbench, and runs it with ramtile_strict_collision, under which such a read returns random data. The lane libraries keep their flip-flop arrays.

With the fault, odd_codes still passes although some reads return random data. Those reads feed no live lane. A window that wraps at Z reads the head word of every bank, and the lanes past a partial group read words whose messages are replaced before the CNU, so these reads can meet the write of a word that the window does not use. The checker of bgn_sch_mem asserts in every run of the scheduler testbench that no live read symbol is written in the cycle of its read (a_used_read_meets_no_write). Every bank word holds one symbol, so the data of a colliding read never reaches a live lane, and the scheduler testbench cannot see this fault. The row survived ``test-sch-macros SCH_TB_TESTS=odd_codes`` with both bank assertions holding, and it now runs against test-ramtile-strict, which checks the wrapper against a plain array.

Waived survivors
~~~~~~~~~~~~~~~~

M01 and M32 survive their tests and are waived with their reasons in ``dv/mutants/waivers.tsv``, which is within the two waivers that the sign-off rules allow. The other 58 rows are killed. Each reason was traced by reading the RTL. No equivalence proof is run for either row, so both waivers rest on the trace alone. ``make mutants`` still applies both rows and runs their tests, and it fails if a third row survives.

M32 sets the reset value of the sequencer's stage-D valid flag. The flag reaches only the sequencer's busy output, which the controller reads only in its flush state, and stage E, which takes it only while the sequencer is enabled. The enable is low at the first clock edge after reset, because the controller is idle, and the clear branch then zeroes the flag. The difference is therefore visible at the ports of bgn_sch_seq during reset, but not at the ports of bgn_sch.

An eqy run at the ports of bgn_sch was tried and dropped. With the datapath units as black boxes, the run flag was cut at their pins and reached the controller state as a free input, and with the read pipeline and the write-back flattened eqy split the design into some 92,000 fragments, more than its partitioning step handles.

The line of M01 is the flush branch of the ECN output register (line 162), not the reset branch above it, which has the same text. With the fault every flush leaves the output valid flag of every ECN set for one cycle, and for as long as the flush lasts. We traced where the flag goes by reading the RTL, without a proof:

* In a backward slot, the merge ECN's flag is read only together with its output busy flag, which the flush clears, and the flag of the backward ECN is not read. The slot outputs do not change.
* In a forward slot, the flag together with a held step of 15 raises fwd_done, and the lane writes that slot's rows into the forward store at the slot's last address. A slot's output step holds 15 after a flush that met the slot at its last step, and the write then comes at the end of that flush or of any later one before the slot restarts. The fault therefore shows at the write port of u_fwd_store, and the row is not equivalent at the ports of bgn_cnu_fwd_slot.
* At the lane outputs it shows only if a check reads a forward-store word that no operation has written since the flush. A check of degree 2 or more reads only the words of its own edges, each written by its own forward operation after the flush or taken from the slot rows before that. A check of degree 1 would read the word before its own address, but the algorithm specification limits the degree to 2 .. 36 and the loader refuses such a code, so no legal test can kill the row.

A proof would have to be made at bgn_cnu_lane, where the difference is held in forward-store words until they are rewritten. It needs an invariant that ties the differing words to the sequencer's addresses, and the lane has some 80,000 state bits, so none was written.
