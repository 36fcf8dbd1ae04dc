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
DRAM buffer                   AXI4 slave over a sparse byte memory. Random AWREADY, WREADY and ARREADY, B and R latency up to a few hundred cycles, SLVERR or DECERR on a chosen burst. Accepts W data ahead of its address. Checks IDs, INCR, 32-byte size, at most 16 beats, no 512-byte crossing, WLAST position, stable payload while waiting, and at most 16 bursts outstanding per direction.
APB master                    APB4 transfers with random idle cycles between them. Checks PSLVERR against the expected outcome and PREADY wait states (at most 512 for a code load).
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
- Completions on one path must leave in the order their headers were accepted. On the soft path this holds among soft jobs and among fallbacks separately, since a fallback joins the soft queue only when its fast decode has failed.
- Statistics counters are read back at the end of every test and compared with the completions seen (ABORT_IGN within the range that the timing of aborts allows). The main program repeats the check after the test body unless the test ends in reset or with the Q-channel stopped, or sets ``final_statistics`` off because it loses counts on purpose.
- SOFT_CYCLES is bounded by the token handshake. It must be at least the number of cycles in which ``tok_req`` and ``tok_gnt`` are both high, less two per grant, and at most the cycles in which either is high plus 64 per grant and per soft-path completion (the idle delay and the jobs that end without the token). A write to the counter restarts both bounds. Without the soft engine it must read zero.
- Every cycle after reset, QACTIVE must be high once a job has been active or a header offered for two cycles, and with only the CPL interrupt enabled ``irq`` must equal ``m_cpl_tvalid`` once that has held two cycles.
- While reset is low and at E0 and E1 no port may accept or offer a transfer, and ``s_apb_pready`` must also be low at E2.

Budgets and control bits are sampled at dispatch, which the ports do not show, so the testbench waits for the instance to drain before it writes one. Only the budget test writes during a decode, on purpose.

A watchdog fails a test when jobs are active and no completion has been accepted for 100,000 cycles (20,000 in the throughput test). The longest legal gap is a soft decode at 16 iterations behind a full queue, well below that. Each test also has a cap of 20 million cycles. A failed bound assertion, an unknown test name or a crash fails the make target.

Tests
-----

The binary takes ``+test=<name>`` and ``+seed=<name>``. Each group runs one process per test and seed, and the make target fails when any of them fails. Logs go to ``build/<target>/``.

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
     - default code, early stop disabled (16 iterations every codeword), command source never idle, DRAM at random latency. It prints cycles per codeword and GB/s of 4,096-byte sectors at 400 MHz and fails above 819 cycles per codeword.
     - built
   * - ``make test-top-soft``
     - soft
     - the soft tests below: every soft and fallback outcome on the default code and on odd codes, first touch, aborts, timeout, withheld token, the layer 0 stop case, demapper ties, and random traffic with soft jobs
     - built, needs the soft engine
   * - ``make perf-soft``
     - perf_soft
     - soft jobs on the default code, early stop disabled (8 iterations every codeword), command source never idle, DRAM at random latency, token granted at once. It prints cycles per codeword and MB/s of 4,096-byte sectors at 400 MHz and fails above 6,553 cycles per codeword.
     - built, needs the soft engine
   * - ``make test-top-encode``
     - encode
     - encoder stream against the model, a read error marks the frame bad, loopback of encoded words through the fast path
     - built, needs the encoder
   * - ``make perf-power``
     - power
     - the power tests below: the idle drop of every clock enable, every enable off while stopped, and SOFT_CYCLES at one default codeword per 819 cycles with one fallback in 100, failing at 3% or more, with the same figure at the full command rate
     - built, needs the soft engine

The bound assertion that no one-port macro of the soft engine sees two accesses in a cycle and that its write buffer never overflows belongs to the scheduler's checker, and the soft group runs with it bound.

``test-top``, ``test-top-random`` and ``perf-fast`` are in ``make test``. The soft, encoder and power groups and ``perf-soft`` join it once those units are in ``rtl/bgn_top.f``, and until then their targets fail with a message saying so. Encode and soft headers are tested only in those groups, since the parser of a top without the unit reports them as unknown opcodes.

Directed tests
~~~~~~~~~~~~~~

=====================  ============================  ===========================================================================================
test                   seed                          checks
=====================  ============================  ===========================================================================================
registers              seed_register_walk            reset values, LLR and code table reset contents, refused accesses (read-only, unmapped, unaligned, partial strobe, illegal budgets) with zero read data, bits outside fields ignored, LLR write of -32
code_loader            seed_loader_rules             every loader reason 1 to 9 against the model, IRQ LOAD and its W1C, entries past Nb ignored, legal codes decode
clean_codeword         seed_quiet_channel            a codeword finishes OK_FAST in zero iterations, and in 16 with early stop disabled
correctable            seed_light_errors             words with 1 to 120 symbol errors decode as the model says
uncorrectable          seed_heavy_errors             no convergence gives REREAD with no data written, fallback off
erased_page            seed_erased_page              all-ones page and a page at the threshold complete ERASED, a page above it does not
crc_mismatch           seed_wrong_codeword           a codeword of a corrupted sector re-encoded with its old CRC converges and completes UNCORRECTABLE with the CRC flag
malformed_headers      seed_bad_frames               bad opcodes with and without data, invalid code, encode with data, TLAST on the header, early and missing TLAST, each followed by a good job
abort_stages           seed_abort_walk               abort while loading (APB), queued, in the fast decoder, in the output pass with AW held off, after the first write, with the completion already queued (ignored), and of idle tags, each followed by a job on the same tag
duplicate_tag          seed_duplicate                a header for an active tag is dropped with its data, IRQ DUP and its W1C, the tag works after its completion, and a header offered from the cycle after a completion is accepted as a new job
timeout                seed_cycle_limit              TIMEOUT while loading and in the decoder, within the sweep bound plus 200 cycles, and no timeout below the limit
code_reload            seed_code_in_use              clearing VALID, CODE_GEOM and entry writes refused while a job on the code is active, writing 1 to a VALID code accepted with CODE_CTRL unchanged (active and idle), the code decodes again, clearing accepted once idle and VALID reads 0, CODE_ERROR for a cleared code, a new code at the same index decodes
budget_change          seed_budget_step              an HDD_ITER write during a decode leaves it at 16 iterations and the next job runs 3
single_job_idle        seed_one_then_silence         one hard job then silence completes, QACTIVE falls, the Q-channel accepts, a header offered while stopped waits, and work resumes
wide_then_narrow       seed_wide_narrow              36-column and 8-column codes alternate back to back in both orders
odd_z                  seed_odd_circulants           Z of 33, 47, 100, 161, 191, 32 and 150 with both parity forms
reset_mid_traffic      seed_reset_writes             reset with write bursts outstanding and a frame half sent, a header offered through reset accepted exactly at E2, an APB access with its setup phase at E1 completing exactly at E3, clean traffic after
qchannel_header        seed_qchannel_close           QREQn during a frame closes the port at the header boundary and is denied with a header waiting, QREQn falling as a header is offered is denied, an idle request is accepted
irq                    seed_irq_bits                 irq level follows the CPL bit and the enables, CPL is not cleared by a write, W1C of DUP and ABORT
statistics             seed_counters                 every counter after a mix of outcomes, and cleared by a write
dma_error              seed_bad_responses            SLVERR and DECERR each give DMA_ERROR, the next job is unaffected
=====================  ============================  ===========================================================================================

Soft tests
~~~~~~~~~~

Every soft test checks each completion against the model field by field, like the other groups. Words aimed at an outcome are drawn until the model gives that outcome, and a test fails when a listed outcome never completes, so a mis-set channel cannot pass unnoticed. Soft jobs use a graded die table (levels 24, 12, 6 and 2 for each sign, hard-input entries 10 and -10) unless stated.

=====================  ==============================  ===========================================================================================
test                   seed                            checks
=====================  ==============================  ===========================================================================================
soft_decode            seed_soft_reads                 soft jobs on the default code with every outcome: OK_SOFT in zero and in several iterations, no convergence, convergence to a wrong codeword (UNCORRECTABLE with the CRC flag), a wrong codeword read clean (zero iterations), erased, plus words at random error rates, all back to back; a soft header on an invalid code and a soft frame of one plane
fallback               seed_fast_fails                 hard jobs with every fallback outcome (OK_FAST, OK_SOFT after the fast path fails, REREAD on the soft path, a wrong codeword ending at once on the soft path, erased), fallback disabled, and both budgets run out with early stop disabled
soft_odd_codes         seed_odd_soft                   soft and fallback outcomes on Z = 100 with 4 and 36 columns and Z = 37 with 5 and 36 columns
first_touch            seed_first_touch                a soft job as the first job after reset, five soft codewords back to back on one code, a reset in the middle of a soft decode followed by a soft job first on a Z = 100 code, and codes alternating
soft_abort             seed_abort_mid_layer            six aborts (header and APB) at random points of a 16-iteration decode, each followed by a soft job on Z = 40 or Z = 100 and one on the default code
abort_overlap          seed_abort_overlap              at two iterations a codeword, the next aborted 300 to 0 cycles before the previous one's token request falls, and a third; then the previous aborted 0 to 60 cycles after its token request falls with AW held off, while the next decodes
soft_timeout           seed_soft_limit                 TIMEOUT at a quarter, half and three quarters of a 16-iteration decode, then clean jobs on the default code and Z = 100; TIMEOUT while the token request waits for a withheld grant, then a soft job
token_withheld         seed_no_budget                  a fallback and a soft job wait 60,000 cycles for a withheld grant while hard jobs complete; neither completes early and the request stays high, then both complete
early_stop_layer0      seed_layer_boundary             the stored case (``dv/tests/cases/early_stop_layer0.txt``) where layer 0 of iteration 3 ends on the codeword and layer 1 would change a decision, alone, behind another soft job and as a hard job
demap_ties             seed_tied_levels                a table of two magnitudes (12 and 6) that ties at least half of the demapped vectors at the 16th and 17th entries, so the lower symbol value decides; soft jobs with it, and fallbacks on the default table, where every vector ties
table_rewrite          seed_table_after_dispatch       a soft job that the graded table decodes waits for its grant while the die table is rewritten with every sign inverted; it must still decode with the table of its dispatch, and the next job takes the new table
random_soft            seed_soft_mix, seed_soft_churn  the random traffic below with soft jobs (30% of decodes, random graded table, 4% erased, DMA errors on 10% of OK jobs), EMS_ITER changes while drained, 120 frames
random_soft_reset      seed_soft_reset_rain            the same with a reset every 15 frames, 90 frames
=====================  ==============================  ===========================================================================================

The early-stop case was found with the model: default code, sector from ``std::mt19937_64`` with the stored seed (one byte per draw), the stored bit positions of the hard plane flipped, soft planes zero and the reset die table. The test recomputes it with the model and fails when the model no longer stops at layer 0 with a later change. The throughput seed of ``perf-soft`` is ``seed_soft_stream`` (16 codewords, the first 4 not counted).

Random seeds are ``seed_busy_ports``, ``seed_mixed_codes``, ``seed_tag_churn`` and ``seed_abort_rain`` (300 frames each) and ``seed_reset_storm`` and ``seed_reset_drizzle`` (200 frames each with a reset every 15). The throughput seed is ``seed_full_stream`` (40 codewords, the first 8 not counted).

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

A successful fast-path decode is not used for the fast path, because its CRC pass (4,320 bytes at 32 bytes a cycle) lies between the fast path's idle point and its first write, which would loosen the bound by more than 130 cycles. Every test that watches the Q-channel also fails when any enable is on while ``qaccept_n`` is low.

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
``make test-hdd``          Besides the random jobs, one case takes the two-step reliability drop. A three-column code at Z = 32 with four symbol errors makes an error-free symbol see both checks vote for one other value while its reliability is 3 and then 2. The model converges after 15 iterations only with a drop of two, and the case checks that the row is reached before comparing the RTL result.
``make test-galois-enc``   Runs ``test-enc`` and checks H c = 0 on every good frame of the encoder unit testbench with the ``galois`` package, an implementation independent of the reference model. It fails when a word file is missing or the number of words differs from the count the testbench wrote.
=========================  ==================================================================================================

``make test-syn`` passes with 388 pages answered, 12 lost to the 17 resets and 200 CRC streams answered. The same stimulus also passed with random initial state seeds 1 to 5, 8 and 9. The answers are checked for value, count and order, not for latency, which the unit contract does not fix.

Cover points
------------

The testbench counts the cover points below and prints them at the end of each test. They are counted, not yet gated: a run does not fail when one stays at zero.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - cover point
     - meaning
     - status
   * - write_data_before_address
     - a W beat accepted before its AW (the master may never do this)
     - built
   * - write_bursts_outstanding_16
     - 16 write bursts open at once
     - built
   * - write_burst_cut_at_512
     - a burst shorter than 16 beats ending on a 512-byte boundary
     - built
   * - write_strobe_partial
     - a W beat with a partial strobe
     - built
   * - write_error_response
     - a B response with SLVERR or DECERR
     - built
   * - read_error_response
     - an R response with an error
     - built, needs the encoder
   * - completion_stalled
     - a completion waiting for TREADY
     - built
   * - tag_reused_next_cycle
     - a header accepted the cycle after its tag's completion
     - built
   * - duplicate_dropped
     - a duplicate header dropped
     - built
   * - duplicate_at_completion
     - a duplicate accepted in the cycle its tag completes
     - built
   * - abort_idle_tag
     - an abort of a tag that is not active
     - built
   * - abort_path_parser, abort_path_fast, abort_path_soft, abort_path_encode
     - ABORTED reported by each stage
     - built (soft and encode need those units)
   * - abort_after_writes
     - ABORTED after some of the job's bytes were written
     - built
   * - abort_lost_to_completion
     - an abort that reached the tag after its completion was queued
     - built
   * - timeout
     - a TIMEOUT completion
     - built
   * - reset_with_writes_outstanding
     - reset with write bursts open
     - built
   * - reset_with_reads_outstanding
     - reset with read bursts open
     - built, needs the encoder
   * - reset_with_frame_open
     - reset inside a command frame
     - built
   * - qchannel_accept, qchannel_deny
     - each Q-channel answer
     - built
   * - stop_cut_an_enable, stop_cut_engine_enable
     - a Q-channel accept that turned off an enable still in its idle delay
     - built
   * - token_granted
     - a soft token granted
     - built, needs the soft engine

Results
-------

On the top with the command unit, register file, power unit, fast path, syndrome unit, output path and encoder (no soft engine in ``rtl/bgn_top.f`` yet):

- ``make test-top``: 21 of 21 tests pass, about 10 s of run time.
- ``make test-top-random``: 6 of 6 seeds pass, about 45 s of run time. Twelve further seeds of each random test were run by hand and passed.
- ``make test-top-encode``: 1 of 1 test passes.
- ``make perf-fast``: 665.7 cycles per codeword, which is 2.46 GB/s of 4,096-byte sectors at 400 MHz (target 819 cycles, 2.0 GB/s).
- ``make perf-power``: 9 of 9 tests pass. After the last port event of its work the encoder enable falls 15 edges later, the fast-path enable 9, the soft engine's 12 and the output path's 14 (limit 16). At one codeword per 819 cycles the soft engine is enabled in 1.90% of cycles, and in 6.46% at the full command rate.
- Of the soft group, soft_decode, first_touch, early_stop_layer0 and perf_soft were run once on a first build of the top with the soft engine and all four fail: no soft decode completes, and soft_decode stops on the scheduler checker's a_read_aligned assertion. The rest of ``make test-top-soft`` has not run. The model side of the soft tests was run alone: every targeted outcome is found within 60 draws on the default code and on the four odd codes, the stored layer 0 case stops after 3 iterations, and the tie table ties 4,262 of the 6,144 demapped vectors of the default code.
- The statistics check at the end of every test, including the SOFT_CYCLES bounds, passes in ``test-top`` and ``test-top-random`` on this top.
- One random run on an earlier version of the command unit stopped on its one-commit-per-cycle assertion after a LENGTH_ERROR frame (TLAST after 138 of 288 beats) met a fast-path completion. It did not recur on the current RTL with the same seed, whose stimulus has since changed.

Building the simulator takes about 6 minutes with two compile jobs.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own copy of the tree and runs the row's test there. The rows run in parallel (``MUTANT_JOBS``, half the cores by default), and the copies share one ccache, so a mutant recompiles only the generated files that its line changes. The reference model library is copied from the main build rather than rebuilt.

The last column of a row names a make target, optionally followed by make variable settings. A top-level row can name single tests, for example ``test-top-named TOP_TESTS=registers,abort_stages``, which runs those tests with every seed that their groups list. A name that no group lists fails the run.

Each copy first builds the model of the target alone (``make model-<target>``) and then runs the test. The verdicts are:

=====================  ==========================================================================================
verdict                meaning
=====================  ==========================================================================================
killed                 the model built and the test then failed on a check (model mismatch, assertion, watchdog)
SURVIVED               the test passed, failed without a reported check, or hit its wall-clock limit
does not build         the mutant broke the build, which is never counted as a kill
line gone              the old text is no longer at its line and does not occur exactly once in the file
=====================  ==========================================================================================

A line moved by later edits is followed when its old text occurs exactly once in the file. The run fails on any survivor that is not waived in ``dv/mutants/waivers.tsv``, on more than two waivers, and on any row that did not run.

Rows by feature
~~~~~~~~~~~~~~~

Rows M35 to M58 were placed by feature rather than drawn. ``dv/mutants/draw.sh --at UNIT FILE LINE TEST`` appends a row for a chosen line and takes its fault from the same operator list as the draw, the first operator that applies. A chosen line may be a net declaration with an assignment, which the draw leaves out. ``dv/mutants/run.sh`` takes row ids as well as unit names (``dv/mutants/run.sh M41 M42``). A line that later edits only indent anew, for example by moving it into a generate block, is followed by its text without the leading blanks.

Each row runs against the cheapest test that should catch it. A scheduler row names one test of the scheduler testbench through ``SCH_TB_TESTS`` (``test-sch SCH_TB_TESTS=back_to_back``), and the datapath rows run the unit tests of the v2c former, the variable-node update and the syndrome tracker.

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
==========  ======================================================  ========================================

M35, M36 and M45 survived their first tests (layer_stop, back_to_back and abort). The first two are killed by the scoreboard assertion a_no_read_past_write in back_to_back and abort, and M45 by kill_sweep, a scheduler test that kills a Z = 40 job every 6 cycles from cycle 30 to 324 after its first page read, so that some kills land while the next layer's decisions wait in the slot queue for the syndrome test. Note that kill_sweep is not yet in the default test list of test-sch.

The run of each row with ``dv/mutants/run.sh``, build and test, took the times below on the shared 8-core machine while it ran about 30 processes, with two or three rows at a time and two compile jobs each. A row on a cold ccache (M48, M49) took much longer than the same kind of row later.

=====  =============================  ==========
row    verdict                        time (s)
=====  =============================  ==========
M35    killed                         56
M36    killed                         63
M37    killed                         85
M38    killed                         289
M39    killed                         67
M40    killed                         101
M41    killed                         140
M42    killed                         115
M43    killed                         93
M44    killed                         61
M45    killed                         60
M46    killed                         78
M47    killed                         24
M48    killed                         1,089
M49    killed                         2,314
M50    killed                         763
M51    killed                         171
M52    killed                         148
M53    killed                         98
M54    killed                         273
M55    killed                         135
M56    killed                         446
M57    killed                         293
M58    killed                         228
=====  =============================  ==========

Collision buffer
~~~~~~~~~~~~~~~~

M53 puts back the fault that the collision buffer of bgn_ram_1r1w_macro removed: a read and a write of the same word reach a macro in one cycle. Only a macro build can reach that line, so ``make test-sch-macros`` builds the scheduler testbench with BGN_RAM_MACROS and the behavioural macro models of the tiling testbench, and runs it with ramtile_strict_collision, under which such a read returns random data. The lane libraries keep their flip-flop arrays.

With the fault, odd_codes still passes although some reads return random data. Those reads feed no live lane. A window that wraps at Z reads the head word of every bank, and the lanes past a partial group read words whose messages are replaced before the CNU, so these reads can meet the write of a word that the window does not use. The checker of bgn_sch_mem asserts in every run of the scheduler testbench that no live read symbol is written in the cycle of its read (a_used_read_meets_no_write). Every bank word holds one symbol, so the data of a colliding read never reaches a live lane, and the scheduler testbench cannot see this fault. The row survived ``test-sch-macros SCH_TB_TESTS=odd_codes`` with both bank assertions holding, and it now runs against test-ramtile-strict, which checks the wrapper against a plain array.

Survivors without a waiver
~~~~~~~~~~~~~~~~~~~~~~~~~~

A waiver needs an equivalence proof, so M01 and M32 are no longer waived and ``make mutants`` fails on them until each is proved or killed.

* M01 sets the output valid of an ECN in its flush branch. It survives test-cnu. We expect no output to change, because a forward slot writes each forward-store word before it reads it and a merge slot is gated by its busy flag, but this has not been proved and the row has not been run against the scheduler testbench, which flushes the lanes at every early stop and kill.
* M32 sets the reset value of the sequencer's stage-D valid flag. The flag is cleared at the first clock edge after reset, because the sequencer enable is low until a job starts, and until then it reaches only the sequencer's busy output, which the controller reads only while it flushes. The fault is therefore visible at the ports of bgn_sch_seq during reset, and equivalence holds only at the ports of bgn_sch from reset. On bgn_sch_seq alone eqy makes the flag a partition of its own, whose two versions differ during reset by construction, and its partitions do not carry the reset state of the controller that hides the difference at bgn_sch. We have found no eqy setup that proves the row.
