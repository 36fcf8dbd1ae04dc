Width study
===========

Before the message widths in the shared definitions are frozen, we repeat on the default code the comparison made in "Computational complexity and quantization effects of decoding algorithms for non-binary LDPC codes" (Wymeersch, Steendam and Moeneclaey): the sum-product algorithm in the probability domain and in the log domain, with fixed-point quantization of the decoder input and of the extrinsic messages. We then compare the bit-exact EMS decoder with a floating-point EMS decoder of the same message length, schedule and iteration cap, at several c2v increment, cost and bit LLR widths.

Setup
-----

Every run uses the default code (2 x 32, Z = 192, rate 0.9375), random data encoded by the model, and BPSK over AWGN with bit LLR 2y / sigma^2. All decoders at one Eb/N0 see the same frames, so the settings are compared pairwise.

* Log-domain SPA and probability-domain SPA work on full 64-entry vectors with the flooding schedule, at most 10 iterations and a syndrome stop after each iteration. The log-domain check node is an exact log-sum-exp convolution. The probability-domain check node uses the Walsh-Hadamard transform over GF(2)^6, with the coefficient permutations on both sides.
* A fixed-point setting (n, m) has n bits of which m are fractional. Point B is the decoder input (symbol vectors) and point C the v2c and c2v messages. Probability vectors are unsigned (n, n) and are normalized to a sum of one before they are quantized.
* The log domain is run in two representations. The signed one holds ln(P(x) / P(0)), as in the paper. The cost one holds the unsigned ln(max P / P(x)), which is the form of the EMS datapath.
* EMS runs the layered schedule with 8 iterations. The float decoder takes the unquantized LLRs. The bit-exact decoder takes bit LLRs rounded with the clip level of the die table (an entry of 31 stands for 15.5 nats), so a 6-bit LLR has two steps per nat and a 5-bit LLR one.
* Where compaction leaves fewer than 16 distinct symbols, the bit-exact decoder fills in at cost 127 as specified. The float decoder has no such ceiling and fills in at the cost of the last ECN output entry instead.

The study is run with ``make widths`` (outside CI). ``WIDTH_FRAMES`` (default 30) sets the frames per point: the log-domain SPA runs half of them, the probability-domain SPA all of them, each EMS setting four times as many and the hard-input sweep the same number per magnitude. These counts are far below what a frame error rate near 1e-2 needs, so the tables also give the symbol error rate (SER) after decoding. The results below come from one run of the sum-product and EMS parts with 30 frames, which took 19 CPU minutes (36 minutes of wall time on a shared machine), and a separate run of the hard-input sweep alone with 20 frames (``widths 20 1 hard``).

Sum-product decoders
--------------------

Log-domain SPA, 15 frames per point:

=================  ======  ============  =======  ==========
setting            Eb/N0   frame errors  SER      iterations
=================  ======  ============  =======  ==========
float              4.4 dB  2 / 15        7.8e-04  8.60
B (8,2) signed     4.4 dB  15 / 15       3.2e-01  10.00
B (8,1) signed     4.4 dB  9 / 15        3.3e-03  9.87
B (10,2) signed    4.4 dB  1 / 15        6.9e-04  8.53
B&C (8,1) signed   4.4 dB  15 / 15       1.1e-02  10.00
B&C (10,2) signed  4.4 dB  2 / 15        7.5e-04  8.60
B (6,1) cost       4.4 dB  2 / 15        9.0e-04  8.67
B&C (6,1) cost     4.4 dB  2 / 15        7.7e-04  8.87
float              4.6 dB  0 / 15        0        5.87
B (8,2) signed     4.6 dB  15 / 15       3.4e-01  10.00
B (8,1) signed     4.6 dB  1 / 15        5.4e-05  7.53
B (10,2) signed    4.6 dB  0 / 15        0        5.80
B&C (8,1) signed   4.6 dB  14 / 15       3.0e-03  10.00
B&C (10,2) signed  4.6 dB  0 / 15        0        5.93
B (6,1) cost       4.6 dB  0 / 15        0        5.87
B&C (6,1) cost     4.6 dB  0 / 15        0        6.00
=================  ======  ============  =======  ==========

The (7,1) cost settings gave the same rows as (6,1).

Probability-domain SPA, 30 frames per point:

===========  ======  ============  =======  ==========
setting      Eb/N0   frame errors  SER      iterations
===========  ======  ============  =======  ==========
float        4.4 dB  5 / 30        7.4e-04  8.27
B (8,8)      4.4 dB  30 / 30       9.7e-03  10.00
B (12,12)    4.4 dB  16 / 30       9.7e-04  9.03
B (16,16)    4.4 dB  6 / 30        7.9e-04  8.37
B&C (12,12)  4.4 dB  24 / 30       5.3e-02  9.60
B&C (16,16)  4.4 dB  6 / 30        3.4e-03  8.47
float        4.6 dB  0 / 30        0        5.87
B (8,8)      4.6 dB  30 / 30       4.3e-02  10.00
B (12,12)    4.6 dB  11 / 30       3.6e-04  7.43
B (16,16)    4.6 dB  2 / 30        6.0e-05  6.17
B&C (12,12)  4.6 dB  19 / 30       9.5e-03  8.87
B&C (16,16)  4.6 dB  3 / 30        2.2e-03  6.30
===========  ======  ============  =======  ==========

We draw these conclusions from the two tables:

* The paper's ordering holds on our code. Probabilities need about 16 bits at the input, and even then quantized messages cost frames and raise the SER, because every normalized message loses its small entries. The log domain matches float with far fewer bits.
* The signed form ln(P(x) / P(0)) needs more range here than in the paper. On a rate-0.94 code at 4.4 to 4.6 dB a symbol LLR relative to symbol 0 reaches about 60 nats, so (8,2) (range 32) clips the correct symbol together with its neighbours and decodes worse than the channel. Ten bits are needed in that form.
* Costs relative to the best entry need no sign and far less range. Six bits at half-nat steps (the step of the die table) match float at both points, for the input and for the messages.

EMS widths
----------

Bit-exact EMS against float EMS, 120 frames per point. A setting gives the c2v increment width, the cost width and the bit LLR width in bits. The current values are 3, 7 and 6.

================  ======  ============  =======  ==========
setting           Eb/N0   frame errors  SER      iterations
================  ======  ============  =======  ==========
float             4.6 dB  7 / 120       1.7e-04  5.11
inc 2, cost 7, 6  4.6 dB  10 / 120      4.2e-05  5.28
inc 3, cost 7, 6  4.6 dB  11 / 120      5.0e-04  5.71
inc 4, cost 7, 6  4.6 dB  120 / 120     1.3e-01  8.00
inc 3, cost 6, 6  4.6 dB  11 / 120      5.0e-04  5.71
inc 3, cost 8, 6  4.6 dB  11 / 120      5.0e-04  5.71
inc 3, cost 7, 5  4.6 dB  120 / 120     1.1e-01  8.00
float             4.7 dB  1 / 120       1.1e-05  4.11
inc 2, cost 7, 6  4.7 dB  12 / 120      3.0e-05  4.72
inc 3, cost 7, 6  4.7 dB  0 / 120       0        4.44
inc 4, cost 7, 6  4.7 dB  120 / 120     1.2e-01  8.00
inc 3, cost 6, 6  4.7 dB  0 / 120       0        4.44
inc 3, cost 8, 6  4.7 dB  0 / 120       0        4.44
inc 3, cost 7, 5  4.7 dB  120 / 120     9.7e-02  8.00
float             4.8 dB  0 / 120       0        3.45
inc 2, cost 7, 6  4.8 dB  10 / 120      1.9e-05  4.12
inc 3, cost 7, 6  4.8 dB  1 / 120       1.4e-06  3.63
inc 4, cost 7, 6  4.8 dB  119 / 120     9.9e-02  7.98
inc 3, cost 6, 6  4.8 dB  1 / 120       2.7e-06  3.63
inc 3, cost 8, 6  4.8 dB  1 / 120       1.4e-06  3.63
inc 3, cost 7, 5  4.8 dB  117 / 120     7.4e-02  7.94
================  ======  ============  =======  ==========

* The cost width hardly matters. Six, seven and eight bits give the same frames, and only one symbol differs at 4.8 dB. Seven bits keep a margin for tables with larger entries.
* The increment width does not just trade storage for accuracy. Two bits leave a floor of about one frame in twelve that stops with one or two wrong symbols. Four bits make the decoder diverge at every point. Three bits are the only width that tracks float.
* A 5-bit LLR at the same clip level fails like a 4-bit increment. What matters is the increment cap measured in cost steps of the input, because the cap bounds the cost of the filled-in entries (127 before compression) and so the c2v floor. We believe the failure comes from the next v2c step, where a large floor is subtracted from a posterior that was clamped at 127 and so favours the symbols that the check node ruled out. We have not traced a failing frame to confirm this.

The results therefore support the current values (cost 7 bits, increment 3 bits, bit LLR 6 bits at two steps per nat), with the caveat below that the increment width is tied to the scale of the LLR table.

Hard-input table magnitude
--------------------------

A hard-input fallback decode sees one magnitude for every bit (table entries 8 and 9). ``make widths`` also sweeps that magnitude on a binary symmetric channel with a bit error rate of 0.15%, 20 frames per magnitude. The float decoder is scale free, so its row is the same at every magnitude.

=========  ======================  ==================
magnitude  bit-exact frame errors  float frame errors
=========  ======================  ==================
2          20 / 20                 5 / 20
4          20 / 20                 5 / 20
8          13 / 20                 5 / 20
12         0 / 20                  5 / 20
16         3 / 20                  5 / 20
24         19 / 20                 5 / 20
31         20 / 20                 5 / 20
=========  ======================  ==================

The bit-exact decoder works only in a narrow window of magnitudes (12 to 16 at this error rate). Below it, the fixed increment cap is large against the costs, as with the 5-bit LLR above. Above it, two or three flipped bits already reach the cost ceiling of 127. We have not swept other raw error rates. Until we have, the die table's hard entries should be programmed near 12, and the register documentation should say so.

Accuracy target
---------------

``make fer`` compares the bit-exact and float EMS decoders on BPSK/AWGN and on the NAND soft-read model and reports the SNR at which each reaches a frame error rate of 1e-2, by log-linear interpolation between the points. The requirement is a gap within 0.1 dB with 5,000 frames per point (``FER_FRAMES``). For the NAND model the gap is given in dB of the cell-voltage sigma (20 log10 of the sigma ratio).

We started a run at the required size with ``make fer FER_FRAMES=5000 FER_THREADS=3 FER_AWGN_POINTS="4.6 4.65 4.7" FER_NAND_POINTS="0.074 0.075 0.076"``, on a machine shared with other jobs. Only the first point had finished when this note was written. At 4.6 dB on AWGN, the bit-exact decoder lost 416 of 5,000 frames (8.3e-2, 5.84 iterations on average) and the float decoder 165 of 5,000 (3.3e-2, 5.18 iterations). This point lies above the 1e-2 crossing for both decoders, so the run does not yet give a gap, and the NAND points had not started. The figures below come from ``fer`` runs of 400 frames per point (1,000 at 4.55 dB), spread over several runs with different point lists. A frame and its noise depend only on the point and the frame number, so points from different runs combine. Each crossing rests on points with 3 to 40 frame errors, so the gaps below are estimates and do not establish the requirement.

BPSK over AWGN (``fer awgn``):

========  =============  ==========  =========================
Eb/N0     bit-exact FER  float FER   iterations (exact, float)
========  =============  ==========  =========================
4.55 dB   264 / 1000     116 / 1000  6.72, 5.96
4.60 dB   38 / 400       15 / 400    5.92, 5.27
4.625 dB  14 / 400       8 / 400     5.39, 4.88
4.65 dB   3 / 400        0 / 400     5.11, 4.57
4.70 dB   2 / 400        1 / 400     4.50, 4.18
4.75 dB   0 / 400        0 / 400     3.99, 3.72
========  =============  ==========  =========================

NAND soft read (``fer nand``, cell-voltage sigma of the 0 state):

======  =============  =========  =========================
sigma   bit-exact FER  float FER  iterations (exact, float)
======  =============  =========  =========================
0.0720  1 / 400        0 / 400    2.60, 2.40
0.0735  0 / 400        0 / 400    3.25, 2.94
0.0745  4 / 400        3 / 400    3.97, 3.50
0.0750  11 / 400       4 / 400    4.44, 3.84
0.0780  386 / 400      304 / 400  7.97, 7.64
======  =============  =========  =========================

* On AWGN the bit-exact decoder crosses 1e-2 at about 4.645 dB and the float decoder between 4.625 and 4.65 dB, so the gap is at most about 0.02 dB. Away from the target the gap is wider (at 4.55 dB the bit-exact decoder loses more than twice as many frames), because its waterfall is steeper.
* On the NAND model the bit-exact decoder crosses 1e-2 at sigma 0.0745 and the float decoder at about 0.0750, a gap of about 0.06 dB. With 3 to 11 errors at the two points this is within the target but not by a margin the counts can support.

