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
     - built
   * - ``make perf-soft``
     - perf_soft
     - soft jobs on the default code, early stop disabled (8 iterations every codeword), command source never idle, DRAM at random latency, token granted at once. It prints cycles per codeword and MB/s of 4,096-byte sectors at 400 MHz and fails above 6,553 cycles per codeword.
     - built
   * - ``make test-top-encode``
     - encode
     - encoder stream against the model, a read error marks the frame bad, loopback of encoded words through the fast path
     - built
   * - ``make perf-power``
     - power
     - the power tests below: the idle drop of every clock enable, every enable off while stopped, and SOFT_CYCLES at one default codeword per 819 cycles with one fallback in 100, failing at 3% or more, with the same figure at the full command rate
     - built

The bound assertion that no one-port macro of the soft engine sees two accesses in a cycle and that its write buffer never overflows belongs to the scheduler's checker, and the soft group runs with it bound.

Every group above is in ``make test``. The long random seeds named in ``TOP_REGRESS`` run only in ``make regress`` (see CI and regression below).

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
timeout_stages         seed_limit_walk               TIMEOUT in the fast path's output pass (a clean word timed to its first write burst, sent again with the limit two edges later, WREADY 3%), an encode job timed out while it waits behind a slow one and one while reading (read data 10%, latency up to 300)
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
small_codes            seed_small_soft                 soft, fast and encode jobs on three-column codes at Z = 32 and Z = 48 (full parity); on the default code a fallback and a soft job stopped two edges after their first write burst (WREADY 3%), a failing fallback stopped 300 edges after its grant, and one stopped while its grant is withheld, each by TIMEOUT and by an APB abort except the fallback in its output pass. Each stopped word is first sent alone to time its stage, then again to be stopped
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

Formal
------

The tag tracker (``bgn_cmd_tracker``) and the power unit (``bgn_pwr``) are proved with SymbiYosys by ``make prove``. Each sits in a wrapper in ``dv/formal`` that drives its inputs freely, apart from the assumptions below, and keeps its own shadow of the state under proof. The tracker is proved at its full size of 32 tags, and the power unit has no size parameter.

Every assumption stands for a rule of a real neighbour, and the same rule is a concurrent assertion in the bound checker of ``bgn_cmd`` or ``bgn_pwr``, so the top-level tests check it on the real units. Every property is written twice under one name: as an immediate assertion in the wrapper, because the Yosys front end takes no temporal SVA, and as a concurrent assertion in the bound checker. Each wrapper also has cover statements, and the cover task fails unless every one is reached, so we know the assumptions leave the proved cases reachable.

=============  ===========================  ======================  ================================  ========
run            wrapper                      engine                  depth                             result
=============  ===========================  ======================  ================================  ========
tracker-prove  ``bgn_cmd_tracker_fv``       smtbmc, bitwuzla        k-induction, 3                    proved
tracker-cover  ``bgn_cmd_tracker_fv``       smtbmc, yices           up to 40, all reached by step 5   reached
pwr-prove      ``bgn_pwr_fv``               abc pdr                 unbounded                         proved
pwr-cover      ``bgn_pwr_fv``               smtbmc, yices           up to 24, all reached by step 6   reached
=============  ===========================  ======================  ================================  ========

The target fails unless every run ends in a pass, so a counterexample, an undecided induction or an unreached cover fails it. Logs go to ``build/formal/``. ``make prove`` takes about 40 s of wall time, most of it the tracker's base case, and 36 s with ``-j2``.

With the new checker assertions bound, ``make test-top``, ``make test-top-random`` (its two CI seeds), ``make test-top-soft``, ``make perf-power`` and ``make perf-soft`` pass on the release RTL. Of the seeds that moved to ``make regress``, only seed_abort_rain has run with these assertions, and passed.

As a check that the proofs can fail, the mutant rows of the two units were applied to copies by hand and run through the proofs. M13 and M16 of the tracker fail ``a_kill_only_active`` and ``a_kill_rises_owed`` in the base case, M29 fails ``a_stopped_quiet`` and ``a_stopped_no_token``, and M30 fails ``a_active_follows``. M15, which breaks the deadline arithmetic, passes the tracker proof, as expected from what that proof leaves out (see below).

Tag tracker
~~~~~~~~~~~

The wrapper keeps two counters per tag: accepts less completions sent on the port, and commits less completions sent. A tag is owed while the two differ and queued while the second is not zero. Both are three bits wide, so a second accept or commit shows as 2 instead of wrapping into a legal value. The wrapper also keeps each tag's code and a backlog of ignored aborts.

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
``a_ignored_count``               the ignored-abort pulse follows the backlog of aborts that missed and of marks an encoder frame did not honour
================================  ================================================================================================

Together they give the tracker's half of one completion per accepted tag. A tag stays active from its accept until its completion is sent, so no second job can take it and no completion finds it free. Accept, commit, send, abort and timeout can meet in any combination in one cycle. A mark set by an abort or a timeout stays visible to the stage holding the job until that job's one completion leaves. Three more assertions tie the tracker's queued bits, code words and ignored backlog to the shadow, so that the induction closes (``a_queued_matches``, ``a_code_matches`` and ``a_backlog_matches``, the first and last also in the checker).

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
``a_accept_returns_to_run``     QREQn rising after an accept reopens the command port
``a_deny_returns_to_run``       QREQn rising after a deny drops QDENY and reopens the command port
``a_accept_idle``               an accept follows a cycle with no active tag, no queued completion, no DRAM work and no token
``a_accept_no_token``           an accept follows a cycle with ``tok_req`` and ``tok_gnt`` low
``a_accept_engines_idle``       an accept follows a cycle in which every engine is idle and no job or result is offered to any engine
``a_deny_has_cause``            a deny follows a header taken while closing or TVALID high while waiting
``a_closing_header_denied``     a header taken while closing is never answered with an accept
``a_stopped_quiet``             while stopped the port is closed, no header is taken, no tag is active and every enable is off
``a_stopped_no_token``          while stopped the soft token is not requested
``a_token_clocked``             the soft engine is clocked while it requests or holds the token, unless stopped
``a_active_follows``            QACTIVE is high in the cycle after pending work or an offered command
``a_idle_inactive``             QACTIVE is low in the cycle after a cycle with neither
``a_enable_when_busy``          each engine's enable is on while it has work, unless stopped
``a_enable_drops``              each engine's enable is off by the 16th cycle without work
``a_out_clocked_after_reset``   the output path is clocked in the first cycle after reset
==============================  ========================================================================================================

The engines' idle flags and work terms are left free. A first version of the proof assumed instead that an engine has work only while a tag is active, a completion is queued, the output path is busy or the token is held, because the power unit then read the engines only through those terms. The top-level tests showed that the neighbours do not keep that rule: the encoder's idle flag is low in the first cycle after reset with no job. So the power unit now counts every engine's work term in its accept decision and in QACTIVE, and the proof needs no rule about the engines.

The enables end at the clock gates inside ``bgn_pwr``, so the wrapper reads them from the unit's own wires by hierarchical reference. The gates themselves and their clocks are not part of the proof.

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
==============================================  ==========================================================================================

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

Two top-level tests were written for bins that no CI test aims at: ``timeout_stages`` (TIMEOUT in the fast path's output pass and in the encoder before and during its reads) and ``small_codes`` (three-column codes at Z = 32 and Z = 48 on every path, and soft and fallback words stopped at each soft stage), both described with the directed and soft tests. Both pass against the model on the coverage build (``timeout_stages`` in 15,596 cycles, ``small_codes`` in 57,524), so they are in the directed and soft groups of ``make test``. ``timeout_stages`` reached stop.timeout.fast.writing and stop.timeout.encode.reading, but its encode job queued behind a slow one was also reading when its limit ran out, so encode.before_read is still open.

The bins have not been counted over a complete coverage run yet (see Code coverage), so the holes and their reasons are still to be listed here.

Code coverage
-------------

``make coverage`` rebuilds every simulation model under ``build/cov`` with Verilator line coverage (``--coverage-line``, which also gives the branch points of every if, else and case item) and user coverage (``--coverage-user``), runs the simulation targets of ``make test`` there (all but ``test-model`` and ``test-galois``, which simulate no RTL), merges the data files with ``verilator_coverage`` and prints the figures with ``dv/cov/cov_report.py``. It stays outside CI. Every model writes its data from a final block that ``dv/cov/cov_dump.sv`` binds to each testbench top, into a file named after the model, test and seed.

A line of ``rtl/<unit>`` counts when it lies in a line or branch point of Verilator, and it is hit when any point that holds it was hit in any instance by any test. Bound checkers (``*_chk.sv``) and the RAM macro mappings (``bgn_ram_1p_macro.v`` and ``bgn_ram_1r1w_macro.v``, which only synthesis and ``test-ramtile`` read) are left out. Toggle and expression coverage are not measured. The branch column counts the branch points that were taken.

The report fails when a test or seed of the run has no data file, when a line of the merged data cannot be parsed, when a unit is below 90% of the lines that the tables below do not list, and when an uncovered line is not listed. Each row of the tables gives a file, its uncovered lines and the reason they are not reached.

Results
~~~~~~~

``make coverage`` has not completed a run. The coverage build of the top model took about 70 minutes on the shared machine (load about 50 on 8 cores, two compile jobs), and one generated file of 5.4 MB, which registers 27,052 coverage points in a single function, was still compiling at ``-O1`` after 42 minutes. It was compiled at ``-O0`` by hand in under a minute and the model linked from it. The make target itself still compiles that file at ``-O1``.

On that build we ran the make targets of the run (``BUILD=build/cov COVERAGE=1 TOP_PAR=2``) for the top level. All 25 tests of ``test-top`` (``timeout_stages`` included), both of ``test-top-encode``, ``perf-fast``, 9 of the 10 tests of ``perf-power`` and ``small_codes`` passed, and ``test-common`` was run by hand with its own command. ``test-top-random`` had not finished a seed after 18 minutes, and ``test-top-soft``, ``perf-soft`` and the other unit testbenches were not run, so ``make coverage-report`` fails on their missing data files. Over the 40 data files that were written, ``cov_report.py`` gives:

=======  ===========  ======  ==============  ===========
unit     lines hit    line %  listed unhit    branches %
=======  ===========  ======  ==============  ===========
cmd      323 of 325   99.4    2               98.1
cnu      210 of 210   100.0   0               100.0
common   89 of 128    69.5    39              92.5
dma      322 of 322   100.0   0               99.3
enc      466 of 480   97.1    14              98.2
hdd      339 of 341   99.4    2               99.2
llr      89 of 139    64.0    50              58.3
pwr      43 of 43     100.0   0               100.0
reg      362 of 362   100.0   0               99.2
sch      691 of 700   98.7    9               98.8
syn      90 of 90     100.0   0               100.0
=======  ===========  ======  ==============  ===========

Every unhit line is listed below with its reason. Only common and llr are below 90% of their lines, because Verilator gives line points to constant functions, which run only at elaboration. Without those lines common is at 100% (89 of 89) and llr at 97.8% (89 of 91).

``rtl/top/bgn_top.v`` holds only instances and continuous assignments, which carry no line points, so it has no row. Of the 132 testbench bins, 105 were hit. The five cover properties of the check-node lane checker were counted too: c_seed_from_store and c_held_back were not hit.

These figures come from a build whose testbench took the stop stage of a parser stop at the completion, so an abort that landed while a frame was loading was counted as parser.queued. The testbench now takes it at the edge where the abort or limit landed.

Uncovered lines
~~~~~~~~~~~~~~~

Every line that the partial run left uncovered is listed below. Elaboration-only and default lines are unreachable in simulation. The others are reachable and wait for a test or for the groups that were not run.

=============================  ==========================================  =====================================================================================
file                           lines                                       reason
=============================  ==========================================  =====================================================================================
rtl/cmd/bgn_cmd_pool.v         184-185                                     a page freed by the parser while its syndrome result is still pending; no test times a frame error or abort to that window
rtl/common/bgn_crc32c_256.v    17,19-31,34-35                              constant function beat_matrix, evaluated only at elaboration
rtl/common/bgn_gf_inv.v        12,15-23,25-27,30,34,36-43                  constant functions field_mul and inverse_table, evaluated only at elaboration
rtl/enc/bgn_enc_disp.v         350-352,402-404                             a full-parity code whose loop shift d is 0 (L = 1); no test builds one, and whether the loader accepts it was not checked
rtl/enc/bgn_enc_disp.v         377                                         default arm of a case that names every state
rtl/enc/bgn_enc_front.v        252-254                                     a column whose leftover bits do not fit the next beat, which depends on Z; none of the encoded codes of the partial run produced it, and the random group and the encoder testbench did not run
rtl/enc/bgn_enc_pack.v         78-80                                       a parity beat that starts exactly on a full data word, which depends on Z; as for bgn_enc_front.v
rtl/enc/bgn_enc_solve.v        375                                         default arm of a case that names every state
rtl/hdd/bgn_hdd.v              375                                         default arm of a case that names every state
rtl/hdd/bgn_hdd_out.v          188                                         default arm of a case that names every state
rtl/llr/bgn_llr.v              45-46                                       a die table entry of -32 used by a soft decode; the registers test writes -32 but no soft job reads it
rtl/llr/bgn_llr_sym.v          26,28-35,43,46-56,58,66,68-76,171,173-187   constant functions cand_count, cand_pos, cand_table and incomparable_mask, evaluated only at elaboration
rtl/sch/bgn_sch_ctl.v          137-138,144-145,198-201                     a kill in the cycle of dispatch, during the column copy or while waiting for an output slot; the soft group, which aborts at random points, did not run
rtl/sch/bgn_sch_ctl.v          177                                         default arm of a case that names every state
=============================  ==========================================  =====================================================================================

Cover holes
~~~~~~~~~~~

The bins that the partial run left at zero, and why:

=============================================  ===========================================================================================
bin                                            reason
=============================================  ===========================================================================================
backpressure.b                                 unreachable: the output path holds BREADY high outside reset, and the DRAM model drops its responses in reset
event.write_data_before_address                the output path never sent W data ahead of its address in these tests; the port allows it, so the bin is kept
stop.abort.parser.loading                      counted as parser.queued by the build that ran (see Results); abort_stages stops a job while it loads
stop.timeout.parser.loading                    as above, for the loading case of the timeout test
stop.timeout.encode.before_read                the encode job that timeout_stages queues behind a slow one had begun reading when its limit of 200 ran out; a limit of a few cycles is needed
outcome.encode.TIMEOUT.parser                  as above
abort.apb.lost_to_completion                   only the random group sends APB aborts at jobs near completion, and it did not finish
code.encode.nb36, dram_error.read.decerr       encode jobs on the 36-column code and read errors with DECERR come from the random group, which did not finish
event.abort_path_encode                        encode jobs are aborted only by the random group, which did not finish
outcome.encode.ABORTED.encode, .parser         as above
stop.abort.encode.before_read, .reading        as above
event.duplicate_at_completion                  a duplicate in the cycle its tag completes comes from the random group's tag churn, which did not finish
event.write_bursts_outstanding_16              16 open write bursts need a long B latency under steady writes, which only the random group gives
outcome.soft.* (five cells)                    the soft group did not run: soft_decode gives CODE_ERROR, LENGTH_ERROR, ERASED and UNCORRECTABLE_CRC, random_soft gives DMA_ERROR
outcome.hard.DMA_ERROR.soft                    DMA errors on fallbacks come from random_soft, which did not run
outcome.hard.UNCORRECTABLE_CRC.soft            the fallback test, which did not run
zero_iterations.*.UNCORRECTABLE_CRC.soft       soft_decode and fallback send wrong codewords read clean; the soft group did not run
outcome.soft.ABORTED.parser, .TIMEOUT.parser   no test stops a soft job while its frame loads; random_soft may, and it did not run
c_seed_from_store, c_held_back (RTL)           cover properties of the check-node lane checker; the check-node testbench and the soft group did not run
=============================================  ===========================================================================================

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

CI and regression
-----------------

CI runs ``.ci/run`` on a clean clone. It installs the apt and pip packages it uses, runs ``make lint``, ``make elab`` and ``make test`` side by side and then ``make mutants``, and ends with a line ``N passed, N failed`` over those four targets. A target that did not run counts as failed. The job counts come from ``nproc``, which follows the affinity mask, so a run under ``taskset`` sizes itself to its cores. Test and the mutant copies use half the cores but never fewer than two make jobs, and every model compiles with two jobs. The wall and processor time of each phase is printed at the end and kept in ``build/ci``.

The run must finish in under 100 minutes on two cores and under 30 minutes on eight.

Long random runs are in ``make regress`` instead, which is not part of CI. Every random test keeps its first seed in ``make test``, and the seeds differ only in their random stream, so every feature of the random traffic stays in CI:

=====================  ==================================================  ==============================================
test                   seeds in ``make regress``                           kept in ``make test``
=====================  ==================================================  ==============================================
random_traffic         seed_mixed_codes, seed_tag_churn, seed_abort_rain   seed_busy_ports (``make test-top-random``)
random_reset           seed_reset_drizzle                                  seed_reset_storm (``make test-top-random``)
random_soft            seed_soft_churn                                     seed_soft_mix (``make test-top-soft``)
random_soft_reset      seed_soft_reset_rain                                reset_soft (``make perf-power``) and first_touch (``make test-top-soft``) for resets around soft decodes, random_soft seed_soft_mix for soft traffic
scheduler random       every seed of ``make test-sch-long``                the directed scheduler tests (``make test-sch``)
=====================  ==================================================  ==============================================

``make regress`` fails on a seed that no group lists.

Lint and elab each check a module once at the parameters it has in bgn_top. The units that bgn_top holds without parameter overrides (bgn_reg, bgn_dma, bgn_enc, bgn_hdd and bgn_syn) have no elab run of their own, because the top's elab flattens them with the same checks. The lanes are black boxes in the top's elab and are elaborated alone. The lint builds of bgn_dma_rd, bgn_cnu_lane, bgn_sch_v2c, bgn_sch_vnu and bgn_sch_syn were dropped, because each module is linted unchanged inside bgn_dma, bgn_cnu or bgn_sch.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own copy of the tree and runs the row's test there. The rows run in parallel (``MUTANT_JOBS``, half the cores by default), and the copies share one ccache, so a mutant recompiles only the generated files that its line changes. The reference model library is copied from the main build rather than rebuilt, and so are the lane libraries with their stubs. A copy rebuilds a lane library only when its mutant touches the lane sources.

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

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A waiver should rest on an equivalence proof. ``make mutant-proofs`` runs ``dv/mutants/prove.sh`` on the rows in MUTANT_PROOFS. The script applies each row to a copy of the RTL in the same way as the mutant runner and runs eqy with the row's configuration (``dv/mutants/<row>.eqy``), with the RTL as gold and the copy as gate. The M32 configuration tries each partition first with the sat strategy (temporal induction in Yosys, depth 5) and then with sby and abc pdr. Both give a complete proof or none, so a bounded result cannot pass. A row counts as proved only if eqy ends in PASS and every partition in its list is proved. Anything else fails the target.

In eqy the registers of the gold design start at X and those of the gate design start free, and a value is compared only where the gold value is not X. A register with a reset is therefore compared from the first cycle in which rst_n is low, and a register without one from its first write.

M32 sets the reset value of the sequencer's stage-D valid flag. The flag reaches only the sequencer's busy output, which the controller reads only in its flush state, and stage E, which takes it only while the sequencer is enabled. The enable is low at the first clock edge after reset, because the controller is idle, and the clear branch then zeroes the flag. The difference is visible at the ports of bgn_sch_seq during reset, so the proof is made at the ports of bgn_sch, with the following setup in ``dv/mutants/M32.eqy``:

* The controller, the sequencer, the read pipeline and the write-back are flattened into bgn_sch. The v2c former, the column memory, the variable-node update, the syndrome tracker, the slot writer, the queues (bgn_sch_queue) and the store of the write-back (bgn_ram_1r1w) are black boxes, so their inputs are proved equal and their outputs are taken as equal.
* The flag, the busy and flush-done nets, the controller state and the run flag are not matched, so the controller state and the flag fall into one partition. The read pipeline and the write-back are not black boxes because both take the run flag, and a black-box pin would make it a cut point.
* The outputs that read the controller state are merged into one partition for PDR, because a held stage keeps the differing flag for any number of cycles and k-induction finds no depth for them.

M32 is not proved yet. A first run with every datapath unit as a black box was stopped after 4,172 of its 4,573 partitions. The sat strategy had proved all of them except the 26 that read the controller state, and PDR, run by hand on the merged partition, then failed because the run flag, cut at the black-box pins of the read pipeline and the write-back, reached it as a free input. With those two units flattened, eqy splits the design into some 92,000 fragments. Its partitioning step writes a table of fragments against partitions into its log, which grows with the square of that count, and it was stopped after 9 minutes and 430 MB of log, so no partition of this setup has been run. The black boxes for the queues and the write-back store did not lower the count much.

M01 is not proved either. Its line is the flush branch of the ECN output register (line 162), not the reset branch above it, which has the same text. With the fault every flush leaves the output valid flag of every ECN set for one cycle, and for as long as the flush lasts. We traced where the flag goes by reading the RTL, without a proof:

* In a backward slot, the merge ECN's flag is read only together with its output busy flag, which the flush clears, and the flag of the backward ECN is not read. The slot outputs do not change.
* In a forward slot, the flag together with a held step of 15 raises fwd_done, and the lane writes that slot's rows into the forward store at the slot's last address. A slot's output step holds 15 after a flush that met the slot at its last step, and the write then comes at the end of that flush or of any later one before the slot restarts. The fault therefore shows at the write port of u_fwd_store, and the row is not equivalent at the ports of bgn_cnu_fwd_slot.
* At the lane outputs it shows only if a check reads a forward-store word that no operation has written since the flush. A check of degree 2 or more reads only the words of its own edges, each written by its own forward operation after the flush or taken from the slot rows before that. A check of degree 1 would read the word before its own address, but the algorithm specification limits the degree to 2 .. 36 and the loader refuses such a code, so no legal test can kill the row.

An eqy proof must be made at bgn_cnu_lane, where the difference is held in forward-store words until they are rewritten. It needs an invariant that ties the differing words to the sequencer's addresses, which k-induction does not find, and the lane has some 80,000 state bits (two 128 x 208 stores, 16 forward and 20 backward slots), far beyond what PDR handles. We did not write such a proof.

Waived survivors
~~~~~~~~~~~~~~~~

M01 and M32 survive and are waived with their reasons in ``dv/mutants/waivers.tsv``, which is within the two waivers that the sign-off rules allow. Neither waiver rests on an equivalence proof, so both stay open.
