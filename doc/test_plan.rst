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
- Completions on one path must leave in the order their headers were accepted.
- Statistics counters are read back at the end of most tests and compared with the completions seen (ABORT_IGN within the range that the timing of aborts allows).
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
     - soft decodes, hard-input fallback, withheld token, abort mid-layer followed by a job on another Z
     - built, needs the soft engine
   * - ``make test-top-encode``
     - encode
     - encoder stream against the model, a read error marks the frame bad, loopback of encoded words through the fast path
     - built, needs the encoder
   * - ``make perf-power``
     - power
     - SOFT_CYCLES over the run at one default codeword per 819 cycles with one fallback in 100, failing at 3% or more, and the same figure at the full command rate
     - built, needs the soft engine

Cases planned for the soft engine that the soft group does not hold yet:

- an early stop found at a layer boundary, with a decision of the next layer changing, which must not reach the CRC, the flip counts or DRAM,
- soft decodes on codes with Z not a multiple of 16, so that the last group is partial and windows wrap into a bank twice,
- two soft codewords back to back on one code, and a soft job right after reset (first-touch rule),
- a bound assertion that no one-port macro sees two accesses in a cycle and that the write buffer never overflows.

``test-top``, ``test-top-random`` and ``perf-fast`` are in ``make test``. The soft, encoder and power groups join it once those units are in ``rtl/bgn_top.f``, and until then their targets fail with a message saying so. Encode and soft headers are tested only in those groups, since the parser of a top without the unit reports them as unknown opcodes.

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

Random seeds are ``seed_busy_ports``, ``seed_mixed_codes``, ``seed_tag_churn`` and ``seed_abort_rain`` (300 frames each) and ``seed_reset_storm`` and ``seed_reset_drizzle`` (200 frames each with a reset every 15). The throughput seed is ``seed_full_stream`` (40 codewords, the first 8 not counted).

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
- ``make test-top-soft`` and ``make perf-power`` have not run against the RTL, because the soft engine is not in the top.
- One random run on an earlier version of the command unit stopped on its one-commit-per-cycle assertion after a LENGTH_ERROR frame (TLAST after 138 of 288 beats) met a fast-path completion. It did not recur on the current RTL with the same seed, whose stimulus has since changed.

Building the simulator takes about 6 minutes with two compile jobs.
