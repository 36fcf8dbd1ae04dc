Width study
===========

Before the message widths in the shared definitions are frozen, we repeat on the default code the comparison made in "Computational complexity and quantization effects of decoding algorithms for non-binary LDPC codes" (Wymeersch, Steendam and Moeneclaey): the sum-product algorithm in the probability domain and in the log domain, with fixed-point quantization of the decoder input and of the extrinsic messages. We then compare the bit-exact EMS decoder with a floating-point EMS decoder of the same message length, schedule and iteration cap, at several c2v increment, cost and bit LLR widths.

Setup
-----

Every run uses the default code (2 x 32, Z = 192, rate 0.9375), random data encoded by the model, and BPSK over AWGN with bit LLR 2y / sigma^2. All decoders at one Eb/N0 see the same frames, so the settings are compared pairwise.

* Log-domain SPA and probability-domain SPA work on full 64-entry vectors with the flooding schedule, at most 10 iterations and a syndrome stop after each iteration. The log-domain check node is an exact log-sum-exp convolution. The probability-domain check node uses the Walsh-Hadamard transform over GF(2)^6, with the coefficient permutations on both sides.
* A fixed-point setting (n, m) has n bits of which m are fractional. Point B is the decoder input (symbol vectors), point C the v2c and c2v messages. Probability vectors are unsigned (n, n) and are normalized to a sum of one before they are quantized.
* The log domain is run in two representations. The signed one holds ln(P(x) / P(0)), as in the paper. The cost one holds the unsigned ln(max P / P(x)), which is the form the EMS datapath uses.
* EMS runs the layered schedule with 8 iterations. The float decoder takes the unquantized LLRs. The bit-exact decoder takes bit LLRs rounded at the die-table scale (31 stands for 15.5 nats, clipped) and the cost and increment widths given in the table.

The study is run with ``make widths`` (outside CI). ``WIDTH_FRAMES`` (default 30) sets the frames per point: the log-domain SPA runs half of them, the probability-domain SPA all of them and each EMS setting four times as many. These counts are far below what a frame error rate near 1e-2 needs, so the tables also give the symbol error rate after decoding.

Results
-------

The run behind these tables did not complete. The machine was shared with several synthesis and Verilator builds, and the log-domain SPA (about 0.2 s per iteration on the default code) did not get past its first Eb/N0 point in the time we had. Only the rows below were measured.

Log-domain SPA at 4.4 dB, 15 frames (``make widths``, interrupted):

==================  ============  ==========  ==========
setting             frame errors  SER         iterations
==================  ============  ==========  ==========
float               2 / 15        7.8e-04     8.60
B (8,2) signed      15 / 15       3.2e-01     10.00
B (8,1) signed      9 / 15        3.3e-03     9.87
==================  ============  ==========  ==========

A shorter run of an earlier build of the same tool (3 frames per setting, 6 for the probability domain) gave:

==================  ========  ============  ==========
setting             Eb/N0     frame errors  SER
==================  ========  ============  ==========
log float           4.4 dB    0 / 3         0
log B (6,1)         4.4 dB    3 / 3         7.1e-01
log B (10,2)        4.4 dB    0 / 3         0
log B&C (8,1)       4.4 dB    3 / 3         1.2e-02
log B&C (10,2)      4.4 dB    0 / 3         0
log B (8,1)         4.6 dB    0 / 3         0
log B&C (8,1)       4.6 dB    2 / 3         6.0e-04
log B&C (10,2)      4.6 dB    0 / 3         0
prob float          4.4 dB    0 / 6         0
prob B (8,8)        4.4 dB    6 / 6         5.1e-03
prob B (12,12)      4.4 dB    3 / 6         2.7e-04
==================  ========  ============  ==========

What the results support
------------------------

* The paper's ordering holds on our code: the probability domain needs many more input bits than the log domain. Eight fractional bits for probabilities fail at every frame, and twelve still lose half of them.
* The signed log-domain form needs a wider range than in the paper. At our operating point a symbol LLR relative to symbol 0 reaches about 60 nats, so (8,2) (range 32) saturates the correct symbol together with its neighbours and the decoder ends worse than the channel. (10,2) matches float in the frames we ran. This range problem is why the datapath keeps costs relative to the best entry.
* The EMS width rows (increments of 2, 3 and 4 bits, costs of 6, 7 and 8 bits, bit LLRs of 5 and 6 bits) were not reached. Until they are, the study neither confirms nor refutes the current values (cost 7 bits, increment 3 bits, bit LLR 6 bits).

Accuracy target
---------------

``make fer`` compares the bit-exact and float EMS decoders on BPSK/AWGN and on the NAND soft-read model and reports the SNR gap at a frame error rate of 1e-2. The requirement is a gap within 0.1 dB with 5,000 frames per point (``FER_FRAMES``). For the NAND model the gap is given in dB of the cell-voltage sigma. Short trial runs placed the NAND waterfall between sigma 0.07 and 0.08 (10 frames per point, all decoded at 0.07, none at 0.08), which sets the default points. No run with enough frames to measure the gap has completed yet.
