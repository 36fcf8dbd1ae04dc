Width study
===========

Before the message widths in the shared definitions are frozen, we repeat on the default code the comparison made in "Computational complexity and quantization effects of decoding algorithms for non-binary LDPC codes" (Wymeersch, Steendam and Moeneclaey, section 3.1, Quantization): the sum-product algorithm in the probability domain and in the log domain, with fixed-point quantization of the decoder input and of the extrinsic messages. We then compare the bit-exact EMS decoder with a floating-point EMS decoder of the same message length, schedule and iteration cap, at several c2v increment, cost, posterior and bit LLR widths and over the range of LLR table scales that firmware may program.

Setup
-----

Every run uses the default code (2 x 32, Z = 192, rate 0.9375), random data encoded by the model, and BPSK over AWGN with bit LLR 2y / sigma^2. All decoders at one Eb/N0 see the same frames, so the settings are compared pairwise.

* Log-domain SPA and probability-domain SPA work on full 64-entry vectors with the flooding schedule, at most 10 iterations and a syndrome stop after each iteration. The log-domain check node is an exact log-sum-exp convolution. The probability-domain check node uses the Walsh-Hadamard transform over GF(2)^6, with the coefficient permutations on both sides.
* A fixed-point setting (n, m) has n bits of which m are fractional. Point B is the decoder input (symbol vectors) and point C the v2c and c2v messages. Probability vectors are unsigned (n, n) and are normalized to a sum of one before they are quantized.
* The log domain is run in two representations. The signed one holds ln(P(x) / P(0)), as in the paper. The cost one holds the unsigned ln(max P / P(x)), which is the form of the EMS datapath.
* EMS runs the layered schedule with 8 iterations. The float decoder takes the unquantized LLRs. The bit-exact decoder takes bit LLRs rounded with the clip level of the die table (an entry of 31 stands for 15.5 nats), so a 6-bit LLR has two steps per nat and a 5-bit LLR one.
* Where compaction leaves fewer than 16 distinct symbols, the float decoder fills in at the cost of the last ECN output entry. The bit-exact decoder fills in at 127 in the check node, and its stored c2v reads the fill back at the last kept cost.

Running the study
-----------------

The study is run with ``make widths`` (outside CI). Its variables are:

======================  =========================  ===========================================================
variable                default                    meaning
======================  =========================  ===========================================================
``WIDTH_SECTIONS``      ``inc spa ems hard nand``  parts to run, in order (``spa`` is ``logspa`` and ``probspa``)
``WIDTH_FRAMES``        50                         least frames per point
``WIDTH_ERRORS``        50                         frame errors at which a point stops
``WIDTH_MAX_FRAMES``    5,000                      most frames per point
``WIDTH_CURVE_FRAMES``  5,000                      frames per point of the increment curves (fixed)
``WIDTH_POINTS``        (section defaults)         Eb/N0 points of ``inc``, ``logspa``, ``probspa``, sigmas of ``nand``
``WIDTH_THREADS``       every core                 decoding threads
``WIDTH_STORE``         ``build/ems/``             file of finished points, none when empty
                        ``widths_points.tsv``
======================  =========================  ===========================================================

A point stops at the first frame count that holds ``WIDTH_ERRORS`` frame errors and at least ``WIDTH_FRAMES`` frames, or at ``WIDTH_MAX_FRAMES``. Frame i at a point draws its data and noise from its own generator, seeded with the channel's named seed (``kSeedAwgn``, ``kSeedBsc`` or ``kSeedNand``) XOR (i + 1) times 0x9E3779B97F4A7C15 XOR the point times 100,000, rounded. The threads decode frames in any order, and the count is then fixed from the results in frame order, so a row is the same on any number of threads (checked with one and two threads on the hard section). The AWGN frames are those of ``make fer``, so the 4-bit curve below repeats its bit-exact counts at 4.60 and 4.65 dB exactly. Each section writes ``build/ems/widths_<section>[_<points>].txt``.

Every point is appended to ``WIDTH_STORE`` as soon as it finishes, with its decoder, setting, Eb/N0 (or sigma or magnitude), frame budget and a fingerprint of what the tool is built from: its own source, the model sources whose objects it links, every header they include, the model makefile and the compiler. A rerun with the same fingerprint prints a stored point exactly as it was printed when it was decoded and decodes only the points it does not find, so a stopped run is continued by giving the same command again. A point that was cut short is not stored and runs again whole. Any change to those sources gives a new fingerprint, and the points of the old one are then ignored.

With the decoders of the runs below, the whole study at these counts needs about 125,000 thread-seconds on the shared machine, about 17 hours on two cores, estimated from those runs and single-frame timings. About two thirds of it is the log-domain SPA at 4.6 dB, where most settings run the full 5,000 frames at about 6 iterations of 0.4 thread-seconds each. We therefore ran the parts in this order, each with ``WIDTH_THREADS=2`` on two cores that other jobs also used, except the log-domain rows at 4.6 dB, which ran last with ``WIDTH_THREADS=4`` on four cores of their own, after the sum-product decoders were made faster (see below).

==============================================  ===========================  ===========================================
run                                             wall time                    state
==============================================  ===========================  ===========================================
``WIDTH_SECTIONS=inc``                          76 min                       full counts
``WIDTH_SECTIONS=probspa WIDTH_POINTS=4.4``     6 min                        full counts
``WIDTH_SECTIONS=logspa WIDTH_POINTS=4.4``      47 min                       full counts
``WIDTH_SECTIONS=probspa WIDTH_POINTS=4.6``     22 min                       full counts
``WIDTH_SECTIONS=logspa WIDTH_POINTS=4.6``      52 min (four threads)        full counts
``WIDTH_SECTIONS=ems``                          22 min                       full counts
``WIDTH_SECTIONS=hard``                         29 min                       full counts
``WIDTH_SECTIONS=nand``                         59 min                       full counts
==============================================  ===========================  ===========================================

After the sum-product runs above, the sum-product decoders were made faster for the rows left, with the same arithmetic. The log-domain check node convolves in AVX-512 registers where the processor has them, summing every output in the same order as before and with no fused multiply-add, and divides by the peak there. Combines with the identity of the forward-backward recursion are copies, the quantizer and the Walsh-Hadamard stages vectorize, and exp of a quantized message difference comes from a table of the same exp values. In processor time on one core of the shared machine (3 to 5 frames at 4.6 dB per setting, against the decoders before the change, repeated runs on a loaded core), the log-domain decoder became 1.6 to 2.4 times as fast with float messages or quantized input alone and 2.6 to 2.9 times with quantized input and messages, and the probability-domain decoder 1.9 to 2.4 times. That took the log-domain rows at 4.6 dB from an estimated 12 hours to 5 to 6 hours on two cores, and they then ran in 52 minutes on four threads. The EMS sections are unchanged.

The model test ``test_spa_exact`` (``make test-model``) holds the decoders to their arithmetic. It runs both against a plain reference, one loop per rule with every combine done, on a small random code for nine settings of both domains, and compares decisions, iteration counts and every posterior to the last bit. It also compares both convolution kernels with the plain sums on random vectors. The decoders before the change pass the same comparison. On the study's own frames at 4.6 dB, the decoders before and after the change gave the same decisions, symbol errors and iteration counts on every one of 1,100 frames compared: frames 0 to 199 with float, B&C (6,1) cost and the probability-domain float and B&C (16,16), 0 to 59 with B&C (8,1) signed, 0 to 49 with B (10,2) signed, B (6,1) cost, B&C (10,2) signed and the probability-domain B&C (12,12), and 0 to 39 with B (8,2) signed. That comparison was run once, with a tool kept outside the project.

Sum-product decoders
--------------------

The sum-product rows below that were run on this release run to 50 frame errors or 5,000 frames. The two float decoders give the same row at 4.4 dB (50 errors in 301 frames, SER 2.75e-04, 8.48 iterations), as they should, because the two domains differ only in their arithmetic.

Log-domain SPA at 4.4 dB (``make widths WIDTH_SECTIONS=logspa WIDTH_POINTS=4.4``):

==================  ============  =======  ==========
setting             frame errors  SER      iterations
==================  ============  =======  ==========
float               50 / 301      2.8e-04  8.48
B (8,2) signed      50 / 50       3.2e-01  10.00
B (8,1) signed      50 / 84       2.6e-03  9.50
B (10,2) signed     50 / 288      3.0e-04  8.50
B&C (8,1) signed    50 / 54       1.0e-02  9.96
B&C (10,2) signed   50 / 267      2.8e-04  8.52
B (6,1) cost        50 / 279      3.5e-04  8.56
B (7,1) cost        50 / 279      3.5e-04  8.56
B&C (6,1) cost      50 / 263      3.4e-04  8.65
B&C (7,1) cost      50 / 263      3.4e-04  8.65
==================  ============  =======  ==========

Probability-domain SPA at 4.4 dB (``make widths WIDTH_SECTIONS=probspa WIDTH_POINTS=4.4``):

===========  ============  =======  ==========
setting      frame errors  SER      iterations
===========  ============  =======  ==========
float        50 / 301      2.8e-04  8.48
B (8,8)      50 / 51       9.2e-03  10.00
B (12,12)    50 / 92       6.4e-04  9.20
B (16,16)    50 / 245      2.8e-04  8.56
B&C (12,12)  50 / 58       7.4e-02  9.78
B&C (16,16)  50 / 172      1.6e-02  8.66
===========  ============  =======  ==========

Probability-domain SPA at 4.6 dB (``make widths WIDTH_SECTIONS=probspa WIDTH_POINTS=4.6``):

===========  ============  =======  ==========
setting      frame errors  SER      iterations
===========  ============  =======  ==========
float        5 / 5000      7.2e-07  5.92
B (8,8)      50 / 50       3.8e-02  10.00
B (12,12)    50 / 135      9.8e-04  7.44
B (16,16)    50 / 1000     6.5e-05  6.07
B&C (12,12)  50 / 68       1.3e-02  9.25
B&C (16,16)  50 / 588      5.0e-03  6.34
===========  ============  =======  ==========

Log-domain SPA at 4.6 dB (``make widths WIDTH_SECTIONS=logspa WIDTH_POINTS=4.6``). At this point the float decoder loses about one frame in 1,000, so most settings ran the full 5,000 frames:

==================  ============  =======  ==========
setting             frame errors  SER      iterations
==================  ============  =======  ==========
float               5 / 5000      7.2e-07  5.92
B (8,2) signed      50 / 50       3.4e-01  10.00
B (8,1) signed      50 / 1183     5.2e-05  7.46
B (10,2) signed     6 / 5000      7.5e-07  5.94
B&C (8,1) signed    50 / 58       2.2e-03  9.91
B&C (10,2) signed   5 / 5000      6.8e-07  5.96
B (6,1) cost        6 / 5000      5.9e-07  5.96
B (7,1) cost        6 / 5000      5.9e-07  5.96
B&C (6,1) cost      6 / 5000      9.1e-07  6.02
B&C (7,1) cost      6 / 5000      9.1e-07  6.02
==================  ============  =======  ==========

We draw these conclusions from the rows above. With 50 frame errors a FER is known to about 28% either way, so only larger differences are read as real. With 5 or 6 errors in 5,000 frames the FER is known only to within a factor of about two, so a difference of one frame there means nothing.

* The paper's ordering holds on our code. The log domain with ten signed bits at the input and the messages, B&C (10,2), decodes like float (50 errors in 267 frames against 301, the same SER). The probability domain needs 16 bits at the input to come near float at 4.4 dB (245 frames), and with 16-bit messages as well it loses 50 frames in 172 and its SER is 60 times that of float, because every normalized message loses its small entries. With 12 bits it loses most frames.
* The probability domain shows the quantization floor that the paper describes. At 4.6 dB, where float loses 5 frames in 5,000, 16-bit input probabilities lose one frame in 20 and 16-bit messages one in 12, so 16 bits are not enough near a FER of 1e-3.
* The signed form ln(P(x) / P(0)) needs more range here than in the paper. On a rate-0.94 code a symbol LLR relative to symbol 0 reaches about 60 nats, so (8,2) (range 32) clips the correct symbol together with its neighbours and decodes worse than the channel (SER 0.32), and (8,1) (range 64) still loses 50 frames in 84 at the input alone. Ten bits are needed in that form.
* Costs relative to the best entry need no sign and far less range. Six bits at half-nat steps (the step of the die table) stay within the band of float at the input and at the messages, and seven bits give the same rows as six.
* The log domain shows no quantization floor near a FER of 1e-3. At 4.6 dB ten signed bits and six or seven cost bits, at the input alone or at the input and the messages, lose 5 or 6 frames in 5,000 where float loses 5, while the eight-bit signed settings lose at least one frame in 24 (input) or nearly every frame (input and messages). The probability domain at 16 bits loses one frame in 12 at the same point, so the log domain needs fewer bits and no normalization, as the paper finds, and six cost bits at half-nat steps are enough for our messages.

Cause of the narrow window
--------------------------

The earlier arithmetic (3-bit increments, compaction fill at 127) worked only at table magnitudes near 12 and failed with a 4-bit increment or a 5-bit LLR. We traced failing frames with the ``trace`` tool of the model (``make build/ems/trace``). It runs the bit-exact and the float decoder in lockstep on the same integer LLRs, so that any change in symbol order comes from the arithmetic and not from the input quantization, and it prints the first messages whose order departs. In every trace below the first departure is a posterior in layer 0 of iteration 1, at the first variable-node update of check 0. The v2c messages still agree there, so the departure comes from the stored c2v. The traces below were run as ``trace hard 8 0.0015 0 3 7 1``, ``trace hard 24 0.0015 0 3 7 1`` and ``trace awgn 4.6 0 4 7 1`` (increment bits, posterior bits, old fill). With 3-bit increments none of the first 41 AWGN frames at 4.6 dB was decoded by float and missed by the bit-exact decoder on the same LLRs, so no such AWGN frame was traced.

* Hard input at magnitude 8 (BSC 0.15%, frame 0, bit-exact wrong, float correct). Every c2v step of 8 is stored as 7, and the fill entries at the end of the message read back at 7 + 7 = 14, where float has 8. The c2v floor is therefore 7 above the last listed entry instead of level with it, and the symbols that the check listed move ahead of the channel's second choices. The posterior of symbol 1299 becomes 19/0 23/1 25/2 3/8 against 19/0 3/8 17/8 18/8 in float.
* Hard input at magnitude 24 (same frame). Every c2v step of 24 is stored as 7, so the check's opinion is 3.4 times weaker than the channel's. Two checks together (14) can never outweigh one wrong bit (24), and the decoder stops correcting.
* AWGN 4.6 dB with a 4-bit increment (frame 0). The c2v costs are 0 to 3 and the fill reads back at 3 + 15 = 18. The symbols in the c2v list are favoured by 15 over every other symbol, and symbol 32 of the first posterior falls from cost 20 (float) to 5.

The fill at 127 thus raises the c2v floor by a full increment cap above the last listed entry. That bias is fixed in cost units, so its weight grows as the table scale falls (magnitude 8 or less, a 5-bit LLR) or the cap rises (4-bit increment). The cap itself flattens every step above it, which weakens the check messages at large magnitudes. The posterior clamp at 127 is not involved in these departures, which happen before any posterior cost reaches 127. An 8-bit posterior changes no frame in the width sweep below.

We changed two rules, which the algorithm specification now gives (Compressed c2v):

* A repeated symbol in a stored c2v gets increment 0. Compaction never keeps a symbol twice, so this applies exactly to the fill, which then reads back at the last kept cost. The float decoder fills at the cost of the last ECN output, which is the same or slightly higher. Only the compressor changes, the check node still fills at 127.
* The increment is 4 bits wide (cap 15, 156-bit c2v word). With the floor fixed, a wider cap no longer hurts at small magnitudes and covers magnitudes up to 24.

EMS widths
----------

The earlier study (3-bit increment, fill at 127, 120 frames per point at 4.6 to 4.8 dB) found that the cost width hardly mattered, that 2-bit increments left a floor of wrong frames, and that a 4-bit increment or a 5-bit LLR made the decoder diverge at every point. The trace above explains the last two. The widths now in the algorithm specification are:

==============  =====  ===============================
width           bits   maximum
==============  =====  ===============================
bit LLR         6      31 (two steps per nat)
message cost    7      127
posterior cost  7      127
c2v increment   4      15
==============  =====  ===============================

``make widths WIDTH_SECTIONS=ems`` runs the chosen widths, each width one bit wider and the narrower settings at 4.5 dB, and the chosen and wider widths at 4.6 dB, each to 50 frame errors or 5,000 frames. The run took 22 minutes of wall time with ``WIDTH_THREADS=2`` on two cores that a layout also used. Every row of a point decodes the same frames.

========================================  =========  ===============  ==========  ==========
setting                                   Eb/N0      frame errors     SER         iterations
========================================  =========  ===============  ==========  ==========
float                                     4.5 dB     50 / 170         2.84e-03    6.59
inc 4, cost 7, post 7, llr 6              4.5 dB     50 / 177         2.05e-03    6.59
inc 5, cost 7, post 7, llr 6              4.5 dB     50 / 170         2.63e-03    6.72
inc 4, cost 8, post 7, llr 6              4.5 dB     50 / 177         2.05e-03    6.59
inc 4, cost 7, post 8, llr 6              4.5 dB     50 / 177         2.05e-03    6.59
inc 4, cost 7, post 7, llr 7              4.5 dB     50 / 542         6.17e-04    6.02
inc 3, cost 7, post 7, llr 6              4.5 dB     50 / 464         6.30e-04    6.07
inc 2, cost 7, post 7, llr 6              4.5 dB     50 / 161         5.94e-04    6.64
inc 4, cost 6, post 7, llr 6              4.5 dB     50 / 177         2.05e-03    6.59
inc 4, cost 7, post 7, llr 5              4.5 dB     50 / 113         4.43e-03    6.99
inc 3, cost 7, post 7, llr 6, fill 127    4.5 dB     50 / 100         7.59e-03    7.33
float                                     4.6 dB     50 / 1,638       1.44e-04    5.17
inc 4, cost 7, post 7, llr 6              4.6 dB     50 / 2,673       8.02e-05    5.09
inc 5, cost 7, post 7, llr 6              4.6 dB     50 / 1,580       1.14e-04    5.27
inc 4, cost 8, post 7, llr 6              4.6 dB     50 / 2,673       8.02e-05    5.09
inc 4, cost 7, post 8, llr 6              4.6 dB     50 / 2,673       8.02e-05    5.09
inc 4, cost 7, post 7, llr 7              4.6 dB     22 / 5,000       5.34e-06    4.65
========================================  =========  ===============  ==========  ==========

* A wider cost or posterior and a narrower cost change no frame at either point, so the clamps do not act here.
* A 7-bit LLR (four steps per nat) gains the most. At 4.6 dB it loses 22 of 5,000 frames (FER 4.4e-3) against 50 of 2,673 (1.9e-2) for the chosen 6 bits, and at 4.5 dB its FER is a third of theirs. The input is then quantized more finely, which is not a change of the message arithmetic, and the die table stays 6 bits wide. A 5-bit LLR loses more (FER 4.4e-1 against 2.8e-1 at 4.5 dB).
* A 5-bit increment is no better than the 4-bit one at 4.5 dB and worse at 4.6 dB (FER 3.2e-2 against 1.9e-2). A 3-bit increment (cap 7) is better at 4.5 dB (FER 1.1e-1 against 2.8e-1), and a 2-bit one is about level with 4 bits in FER at a lower SER. The cap acts as a scaling of the check messages against the channel, which helps min-sum, so the rule that one bit more never hurts does not hold for the increment. The increment curves below give the difference in dB.
* The earlier arithmetic (3-bit increment, fill at 127) loses most, 50 of 100 frames at 4.5 dB.
* The bit-exact decoder with the chosen widths loses fewer frames than float at 4.6 dB (FER 1.9e-2 against 3.1e-2), as in ``make fer``.
* 4.5 dB lies near a FER of 2.8e-1, so the 4.5 dB rows rank the widths but give no distance in dB.

C2V increment curves
--------------------

``make widths WIDTH_SECTIONS=inc`` runs the bit-exact decoder with 3-, 4- and 5-bit increments (7-bit costs and posterior, 6-bit LLRs) at 4.55, 4.60 and 4.65 dB, 5,000 frames per point and the same frames for every width. The crossing of FER 1e-2 is interpolated on log FER between the two points around it, and a curve that does not bracket it is extended by 0.05 dB on the side that lacks it (none was). The run took 76 minutes of wall time with ``WIDTH_THREADS=2``.

=================  ====================  ====================  ====================
Eb/N0              3 bits (cap 7)        4 bits (cap 15)       5 bits (cap 31)
=================  ====================  ====================  ====================
4.55 dB            146 / 5,000           441 / 5,000           632 / 5,000
4.60 dB            30 / 5,000            100 / 5,000           171 / 5,000
4.65 dB            6 / 5,000             19 / 5,000            34 / 5,000
iterations, 4.60   4.72                  5.09                  5.26
FER 1e-2 at        4.584 dB              4.621 dB              4.638 dB
against 4 bits     0.037 dB better       0                     0.017 dB worse
=================  ====================  ====================  ====================

* The chosen 4-bit increment is 0.037 dB from the best of the three widths (3 bits). On the same frames the 3-bit decoder loses about a third of the 4-bit frames at every point (146 against 441, 30 against 100, 6 against 19), so the order is not noise.
* The 4-bit counts at 4.60 and 4.65 dB are those of ``make fer``, where the float decoder crosses at 4.643 dB on the same frames. All three widths therefore cross ahead of float and meet the 0.1 dB target.
* We keep 4 bits. A cap of 7 flattens every c2v step above 7, so on hard input at magnitudes above 14 two checks can no longer outweigh one wrong bit, as traced above at magnitude 24. The hard-input range of 6 to 24 was measured with 4 bits only, and a 3-bit increment was not run on hard input with the present fill rule. A scale that does not depend on the increment width, applied where the c2v meets the posterior, would give the 3-bit scaling on soft input without that limit. It is not built.

Hard-input table magnitude
--------------------------

A hard-input fallback decode sees one magnitude for every bit (table entries 8 and 9). ``make widths WIDTH_SECTIONS=hard`` sweeps that magnitude on a binary symmetric channel at two raw bit error rates, each magnitude to 50 frame errors or 5,000 frames. The float decoder is scale free, so it runs once per error rate. A bit-exact row is within the band when its FER is at most the upper end of the 95% Wilson interval of the float FER. The run took 29 minutes of wall time with ``WIDTH_THREADS=2`` on two cores that a layout also used.

=========  =========  ================  ==========  ==========  ===============
raw BER    magnitude  frame errors      FER         iterations  against float
=========  =========  ================  ==========  ==========  ===============
0.14%      float        50 / 445        1.1e-1      3.81        reference
0.14%      6            50 / 589        8.5e-2      3.64        no worse
0.14%      8            50 / 1,827      2.7e-2      3.42        no worse
0.14%      12           50 / 2,167      2.3e-2      3.42        no worse
0.14%      16            7 / 5,000      1.4e-3      2.41        no worse
0.14%      24           50 / 2,065      2.4e-2      2.61        no worse
0.14%      31           50 / 102        4.9e-1      5.70        worse
0.11%      float        50 / 1,464      3.4e-2      2.81        reference
0.11%      6            50 / 1,879      2.7e-2      2.73        no worse
0.11%      8            31 / 5,000      6.2e-3      2.60        no worse
0.11%      12           22 / 5,000      4.4e-3      2.60        no worse
0.11%      16           11 / 5,000      2.2e-3      2.15        no worse
0.11%      24           50 / 1,739      2.9e-2      2.40        no worse
0.11%      31           50 / 72         6.9e-1      6.42        worse
=========  =========  ================  ==========  ==========  ===============

* At both error rates every magnitude from 6 to 24 loses no more frames than the float decoder, and from 8 to 16 far fewer. The increment cap of 15 scales the check messages down against the channel, which helps on hard input, where the float min-sum decoder is overconfident.
* Above 16 the frame errors rise again, and at 31 the bit-exact decoder loses about half and two thirds of its frames. With steps capped at 15, the two checks of a symbol (30) no longer outweigh one wrong bit (31). The register documentation (LLR tables) therefore gives 6 to 24 as the range for the hard entries.
* The float decoder sits at 1.1e-1 and 3.4e-2 at the two error rates, so the second point lies above the FER of 1e-2 that was aimed at.
* The earlier arithmetic lost 13, 0, 19 and 20 of 20 frames at magnitudes 8, 12, 24 and 31 (0.15%, float 5 of 20).

NAND table scale
----------------

``make widths WIDTH_SECTIONS=nand`` decodes soft reads with the die table of the read model scaled by 0.75 and 1.5 (entries clipped at 31) against the unscaled table, on the same frames, each point to 50 frame errors or 5,000 frames. The sigma at FER 1e-2 is interpolated on log FER between the two points around it, and the shift is given in dB of sigma against the unscaled table (positive is better). The run took 59 minutes of wall time with ``WIDTH_THREADS=2`` on two cores that a layout also used.

=============  ==============  ==============  ==============  ===============  =========
table          sigma 0.0762    sigma 0.0752    sigma 0.0742    sigma at 1e-2    shift
=============  ==============  ==============  ==============  ===============  =========
unscaled       50 / 758        28 / 5,000      3 / 5,000       0.07544          0
scaled 0.75    50 / 496        50 / 4,906      10 / 5,000      0.07519          -0.028 dB
scaled 1.5     50 / 2,540      16 / 5,000      9 / 5,000       0.07583          +0.045 dB
=============  ==============  ==============  ==============  ===============  =========

Both scaled tables stay within 0.1 dB of the unscaled one. The smaller table loses a little, because its steps are coarser after rounding, and the larger one gains a little, as the earlier 1,000-frame run also showed (-0.003 and +0.035 dB).

Accuracy target
---------------

``make fer`` compares the bit-exact and float EMS decoders (message length 16, 8 iterations) on BPSK/AWGN and on the NAND soft-read model. It first runs a grid of points with ``FER_SEARCH`` frames (default 300), takes the bracket from the last point where both decoders lie above a FER of 1e-2 to the first point where both lie below, runs the bracket with ``FER_FRAMES`` frames (default 5,000) and widens it by a grid point when the full runs do not bracket both crossings. It then prints the crossing of each decoder by log-linear interpolation and the gap. For the NAND model the gap is given in dB of the cell-voltage sigma (20 log10 of the sigma ratio). ``FER_THREADS`` sets the threads (default every core).

The requirement is a gap of at most 0.1 dB on each channel with 5,000 frames per point. The run below (``make fer FER_THREADS=5``, default points and frame counts) meets it on both channels. The bit-exact decoder crosses FER 1e-2 at a worse channel than float on both, so the gap is negative. It took about 70 minutes of wall time on the shared machine.

BPSK over AWGN:

======  =======================  =======================  ===========================
Eb/N0   bit-exact frame errors   float frame errors       iterations (bit-exact, float)
======  =======================  =======================  ===========================
4.50    79 / 300                 88 / 300                 6.62, 6.66
4.55    26 / 300                 39 / 300                 5.96, 5.99
4.60    100 / 5,000              165 / 5,000              5.09, 5.18
4.65    19 / 5,000               41 / 5,000               4.52, 4.58
======  =======================  =======================  ===========================

FER 1e-2 is crossed at 4.621 dB (bit-exact) and 4.643 dB (float), a gap of -0.022 dB.

NAND soft reads (cell sigma):

======  =======================  =======================  ===========================
sigma   bit-exact frame errors   float frame errors       iterations (bit-exact, float)
======  =======================  =======================  ===========================
0.0780  220 / 300                226 / 300                7.63, 7.62
0.0770  79 / 300                 91 / 300                 6.41, 6.52
0.0760  188 / 5,000              302 / 5,000              4.80, 4.90
0.0750  16 / 5,000               43 / 5,000               3.81, 3.85
0.0740  5 / 5,000                15 / 5,000               3.19, 3.19
======  =======================  =======================  ===========================

FER 1e-2 is crossed at sigma 0.0755 (bit-exact) and 0.0751 (float), a gap of -0.044 dB.

The figures of the earlier arithmetic (AWGN 4.6 dB at 5,000 frames: 416 bit-exact frame errors against 165 for float) no longer apply.
