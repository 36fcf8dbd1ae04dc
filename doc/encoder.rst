Encoder
=======

bgn_enc turns an encode job into a codeword on the encoder stream. It reads D - 4 bytes of the job's buffer through the AXI4 read engine (bgn_dma_rd), appends the CRC-32C, streams the data bits as they arrive and follows them with p0 and p1. The encoding rules are those of the algorithm specification (section Encoding), and the port behaviour is that of the interface specification (section Encoder stream).

Structure
---------

A job passes through five blocks in order. The job queue holds two jobs and every other block one, and the solver and the packer share theirs, so up to five jobs are in the encoder at once.

=============  ======================================================================================
block          work
=============  ======================================================================================
dispatch       takes the job from the queue, reads the p0 and p1 column descriptors, derives the frame
               geometry, sends the read request and computes the solve constants
job queue      two dispatched jobs waiting for the front end
front end      CRC and CRC insert, the column gearbox and the data syndromes (bgn_col_acc)
solver         p0 and p1 from the two syndromes, by rotate, scale and add steps
packer         the last data bits, p0 and p1 cut into 256-bit beats
=============  ======================================================================================

Data beats go from the front end into a 64-beat buffer (bgn_ram_1r1w) and leave from there on the stream. The output stage takes each frame's whole data beats from the buffer and the rest from the packer, then sends the completion once the last beat has been taken on the port. A frame order record, written at dispatch, keeps frames and completions in job order.

We keep the read engine outside the encoder so that bgn_dma owns every AXI port. It splits each request into INCR bursts of at most 16 beats that never cross 512 bytes, keeps up to 16 bursts in flight and returns the beats in order, each with its error flag and a last flag on the request's final beat. It takes a request only in a cycle in which the request's first burst is loaded into the AR register, so ARVALID for that burst rises in the next cycle (see Abort and timeout). That register must then be empty, not just handing its burst over, so that ARREADY does not reach the request port.

The read engine counts beats rather than trusting RLAST. Its burst tracker holds the length of every burst in flight, and a burst ends when that many beats have entered the data FIFO. An R beat is taken only with RID 0 while a burst is outstanding, and any other beat is accepted and dropped before the FIFO. RREADY therefore stays high while no burst is outstanding, even with the FIFO full, because a stray beat held there would be taken as the first beat of the next burst. A beat whose RLAST disagrees with the count is passed on with its error flag set. After an early RLAST the engine lowers RREADY and fills the rest of the burst with zero beats flagged as errors, so the encoder always receives the beats it asked for and ends the job with DMA_ERROR instead of waiting.

Either kind of misplaced RLAST also sets the resync flag (``r_resync_q``). A slave that sent a burst too long or too short has shifted every beat after it, so while the flag is set each beat taken is flagged as an error, no request is taken and no new burst is loaded into the AR register. The rest of a request in progress still goes through the splitter, but its bursts enter the tracker marked as skipped and never reach AR. A skipped burst is filled whole with error beats once it is the oldest, and it does not count as outstanding, so RREADY stays high for any beat that arrives meanwhile. The job therefore gets all its beats without waiting for the slave.

The flag clears only when the slave has sent every RLAST it owes. ``r_rlast_owed_q`` counts AR handshakes up and R handshakes with RID 0 and RLAST down, never below zero, and the flag clears in a cycle in which that count is zero, the tracker is empty, no request is in progress and RVALID is low. The rest of a long burst then arrives with nothing outstanding and is dropped, however long the slave pauses before sending it. A slave that withholds an owed RLAST keeps the flag set until reset, which is why the request in progress is filled rather than read: a job whose bursts could not be issued would never complete, not even by its cycle limit. Outside a resync the count equals ``outstanding_q``, and in a resync only the address already in the AR register can still be accepted, so the count never passes 16. The request port and the splitter wait on registered state only, so ARVALID and RREADY stay outputs of registers (see the interface specification, section AXI4 responses).

Front end
---------

The read beats are masked past the last buffer byte and fed through bgn_crc32c_256, 32 bytes a cycle. The final CRC is placed right after the last read byte, so it can spill into one extra beat, and every bit from D bytes to the end of the data part is zero.

The gearbox cuts the data bits into 6Z-bit column words. A beat that completes a column starts the next column with its remaining bits in the same cycle. Below Z = 43 the rest of a beat can fill a whole column by itself. Such a beat is then held for a second cycle, so small codes run below one beat a cycle. Each column word goes to bgn_col_acc together with its descriptor, which is read one cycle ahead from the column port of bgn_reg. Dispatch takes that port for two cycles per job and the gearbox waits when it needs a descriptor in the cycle after.

The last column of a job is held while the solver is busy. The syndromes are complete three cycles after it (the accumulator latency) and the solver takes them in that cycle, because the next job's first column clears the accumulator right after.

Parity solve
------------

The solver has two column stages: a rotate stage (operand select and bgn_rot_col) and a scale stage (bgn_gf_mul_col, XOR with a base operand and write-back). A step y = base + h R^s x therefore takes two cycles, and a dependent step issues right after. The staircase form needs three steps:

* v = h_E^-1 R^-sE t1
* p0 = h_A^-1 R^-sA t0
* p1 = v + (h_C / h_E) R^(sC - sE) p0

The full form first eliminates p1 and then sums the loop of the algorithm specification by doubling:

* v = h_E^-1 R^-sE t1
* w = t0 + h_B R^sB v
* u = (1 + g^L)^-1 h_A^-1 R^-sA w, which is also the first partial sum
* for each bit of L below its leading one: S_2m = S_m + g^m R^(md) S_m, then S_2m+1 = u + g R^d S_2m if the bit is set
* p1 = v + (h_C / h_E) R^(sC - sE) p0 with p0 the final sum

The factor (1 + g^L)^-1 is folded into the coefficient of u, so no separate scaling step is needed. L is at most 192, so the loop takes at most 14 steps, and a full-form solve at most 18 steps (36 cycles). On the default code (d = 28, L = 48) it takes 10 steps, 20 cycles.

The constants g, d, L, g^L, the inverse coefficients and the rotation amounts are computed at dispatch while the previous job streams. L = Z / gcd(d, Z) comes from a binary gcd and a restoring division, one step a cycle, so dispatch takes about 45 cycles per job in the worst case. The solver also carries the tail beat (the data bits of the beat that is shared with p0) to the packer.

Packer and output
-----------------

The packer starts from the tail beat and fills each beat from a bit window into p0, then p1. When p0 ends inside a beat, the beat is topped up with the first bits of p1 in the same cycle, so the parity part of a frame leaves at one beat a cycle with no gap. The solver holds p0 and p1 until the packer has sent the last beat.

The outcome of a frame is taken when its last beat is first offered to the output register and is then held. The last beat carries TUSER[5] = 1 when the job saw a read error or when its tag is in the kill mask at that point. The completion then carries ABORTED or TIMEOUT for a killed tag, else DMA_ERROR after a read error, else OK_ENCODE.

Abort and timeout
-----------------

Dispatch checks the kill mask when it takes a job from the queue, and then in every cycle until the read engine has taken the job's read request. A job killed up to that point has issued no read and is dropped: it reads nothing, sends no frame and its completion is written into the frame order record at once, so it still leaves in job order. A killed job withdraws its read request if the read engine has not taken it yet. The engine allows this, since it copies a request only in the cycle that takes it. A started job writes its frame record only after the request has gone, so a dropped job leaves no frame record behind.

The interface specification counts a read as issued from the first cycle in which ARVALID is high for the job's first burst, because ARVALID may not be withdrawn once it is asserted. The read engine therefore takes a request only together with its first burst, and ARVALID rises in the cycle after the hand-over. An address that is waiting for ARREADY thus always belongs to a job that runs on, and a request never waits inside the engine behind the bursts of the job ahead, where it could be neither dropped nor kept from reading. Dispatch registers the kill mark of its job, so that the read request does not depend on the command unit in the same cycle. A mark set two or more cycles before the first ARVALID cycle drops the job, and a later one does not.

A job that is killed after the hand-over runs to the end. It reads its whole buffer, which keeps the read accounting and the frame length simple, and its frame is marked bad. The job is at most one frame long, so this costs at most one codeword time.

Ports
-----

===================  ====  =====  ==============================================================
port                 dir   width  description
===================  ====  =====  ==============================================================
enc_job_valid        in    1      encode job queue from bgn_cmd
enc_job_ready        out   1
enc_job_data         in    52     job descriptor (tag, code and address are used)
cmd_kill_mask        in    32     tag aborted or timed out, held until the tag completes
cmd_kill_timeout     in    32     the mark was a timeout
enc_cpl_valid        out   1      completions to bgn_cmd, in job order
cmd_enc_cpl_ready    in    1
enc_cpl_data         out   64     completion word, path 3
reg_code_z           in    64     Z of every code
reg_code_nb          in    48     Nb of every code
enc_col_code         out   3      column descriptor port of bgn_reg
enc_col_idx          out   6
reg_enc_col_desc     in    30     registered, valid the cycle after the request
enc_rd_req_valid     out   1      read request to bgn_dma_rd
dma_rd_req_ready     in    1      high only when the first burst can load the AR register
enc_rd_req_addr      out   35     buffer address in 32-byte units
enc_rd_req_beats     out   8      ceil((D - 4) / 32)
dma_rd_data_valid    in    1      read beats, in request order
enc_rd_data_ready    out   1
dma_rd_data          in    256
dma_rd_data_err      in    1      RRESP was SLVERR or DECERR
m_enc_tvalid         out   1      encoder stream
m_enc_tready         in    1
m_enc_tdata          out   256
m_enc_tlast          out   1
m_enc_tuser          out   6      {bad, tag}
enc_idle             out   1      registered, no job or data anywhere in the encoder
===================  ====  =====  ==============================================================

bgn_dma_rd has the request and data ports above under the names rd_req_valid, rd_req_ready, rd_req_addr, rd_req_beats, rd_data_valid, rd_data_ready, rd_data, rd_data_err and rd_data_last, the full AXI4 read channels (m_axi_ar* and m_axi_r*) and rd_idle (no request, burst or beat in the engine).

Reduced configuration
---------------------

The figures in this note are those of the full-size build. For layout, the same RTL is also built with BGN_REDUCED, which sets the largest circulant to 32. A column word is then 192 bits, narrower than a 256-bit beat. bgn_enc_front and bgn_enc_pack handle this in a generate branch of their own: the gearbox places the low bits of the shifted beat in the column register, and the packer pads a parity column with zeros to a beat. The column ports between front end, solver and packer follow the size header (bgn_size.vh). The bit counts of the gearbox and the packer (FILL_W, POS_W) and the symbol, bit and byte counts of dispatch (K_W, BITS_W, BYTES_W) are derived from the largest circulant, so the full-size build does not change.

The loader then accepts only Z = 32. A 2 x 32 code at Z = 32 has 1,024 symbols, which take 48 command beats per plane and 24 beats on the encoder stream. make lint and make elab read the reduced encoder from ``rtl/bgn_top_reduced.f``. The encoder testbench (make test-enc) runs at full size only.

Throughput
----------

The encoder sends one beat a cycle in steady state. The front end needs 135 cycles for a default codeword and the port 144, and the data buffer absorbs the solve between frames. The read engine runs up to three jobs ahead of the front end, limited by its 16 bursts in flight.

A default codeword is read in 9 bursts with 135 beats. A burst holds one of the 16 slots from its AR handshake to its last R beat, and the read engine leaves the slot idle for two more cycles before the next AR handshake on it. We call the DRAM latency of a burst the cycles from its AR handshake to the first R beat that the DRAM would send if the R channel were free. At 144 cycles per codeword the slots are just enough for a fixed latency of 239 cycles (9 x (239 + 2) + 135 = 2,304 = 16 x 144 slot cycles), and a longer fixed latency costs throughput. A latency that varies from burst to burst can cost throughput even when no burst exceeds 239 cycles, because with one read ID the slave answers in order and a burst may wait behind a slower one, holding its slot longer: with each burst drawn from 230 to 239, 11 of 200 stimulus draws gave 144.07 or 144.13 cycles per codeword and the others 144.00 (the testbench below with that range, 20 jobs and the stimulus seed changed; no make target runs it).

The unit testbench (make test-enc) measures the time between the first beats of successive frames over 20 default codewords, with the port always ready and buffers aligned to 512 bytes. It draws the latency of each burst at random from three ranges, with a stimulus seed that is fixed in the testbench (ENC_TB_SEED sets only Verilator's initial values). It fails above 144.05 cycles per codeword for the first two ranges and only reports the third.

=====================  ===================================
DRAM latency (cycles)  cycles per codeword, default code
=====================  ===================================
100 to 200, random     144.00
230 to 240, random     144.00
150 to 250, random     144.00 (reported only)
=====================  ===================================

These figures hold for the testbench's own draw only. The second and third ranges reach past 239 cycles, every range varies from burst to burst, and the third is reported and not checked (see the README, Known issues). Buffers that do not start on a 512-byte boundary take one more burst per job and may lose a little.

Verification
------------

The unit testbench (dv/enc) runs bgn_enc with bgn_dma_rd against an AXI4 read slave model with random latency, backpressure and injected SLVERR and DECERR responses. Every good frame is compared byte for byte with the reference model's encoder, on the default code and on random legal codes of both parity forms with Z off multiples of 16, including Z below 43. Read errors, kills in the queue and after dispatch, and a reset with bursts in flight are checked for frame length, the bad flag, the completion status and order. The testbench names a job's first read by its address, and a job whose kill mark is set two or more cycles before that read is offered must read nothing and send no frame. The error phase prints how many kills fell on each side. The bound checkers (bgn_enc_chk, bgn_dma_rd_chk) assert the stream and AXI4 read rules, that a killed job never offers its read request and withdraws one only for a kill (a_rd_req_live, a_rd_req_hold), that an accepted request has its first burst on AR in the next cycle (a_req_first_burst) and that no burst reaches beyond the beats of the requests taken (a_ar_requested). On the R side bgn_dma_rd_chk makes no assumption about the slave. It asserts that a beat is taken exactly when it carries RID 0 and beats are owed (a_r_taken, a_beat_due), that a beat with nothing owed is accepted (a_stray_taken), that each burst hands on exactly ARLEN + 1 beats (a_burst_length), and that the burst tracker is never popped while empty (a_trk_pop_filled). It keeps its own fill and resync state from the beat count and asserts that a beat with RLAST out of place, a fill beat and a beat taken in a resync are flagged as errors (a_misplaced_error, a_fill_error, a_resync_error), that any other beat with an OKAY response is not (a_beat_clean), that RREADY is low during a fill (a_fill_no_rready), and that no new address is loaded for AR and no request is taken in a resync (a_resync_no_ar, a_resync_no_req). Its resync ends on its own count of owed RLASTs, kept as AR handshakes against RLAST beats of RID 0 in two counters. The checker asserts that the engine's count equals it (a_owed_count), that at most 16 RLASTs are owed (a_owed_max), that outside a resync the count equals the bursts outstanding (a_owed_open), that skipped bursts come only in a resync with nothing outstanding and carry error beats (a_skip_resync, a_skip_error), and that the engine reports idle only with nothing owed, asked or outstanding and no resync (a_idle_settled). The checker is bound wherever bgn_dma_rd is built, in the encoder testbench and in bgn_dma.

Two phases of the testbench drive a faulty slave, one fault at a time. In the first, 80 jobs run while a quarter of the bursts sent with the slave in line are sent one beat long, with RLAST only on the extra beat and a pause of 20 to 200 cycles after it, or one beat short with RLAST on the last beat sent. The job whose burst is faulty must complete DMA_ERROR, and a job may complete DMA_ERROR only if one of its bursts was accepted between the faulty burst's AR handshake and the first cycle in which the slave has sent every beat and nothing is offered on AR or R. Every other job must complete OK, and every good frame must match the model, so a job that completes with another job's data fails. The phase fails unless a long burst met another burst outstanding, a short burst was sent, an address was loaded in the cycle of a misplaced beat and a request was cut short. In the second phase one burst is sent without RLAST. The jobs behind it must be killed by a time-out before their first read address and complete TIMEOUT without a frame, the read engine must stay busy, and after a reset the next jobs must complete OK. On the RTL before the owed RLAST count, the first phase failed with a good frame of wrong bytes and with more than 16 bursts outstanding at the slave.

Synthesis
---------

Each block was synthesized alone in an early run of the unit flow with the block as its top, and timed at the slow corner with a 2.5 ns clock, before placement and without wire load. No make target selects a block, the command of these runs was not recorded, and they predate the current RTL.

==============  =======  ==========  ======================
block           cells    area (um2)  worst setup slack (ps)
==============  =======  ==========  ======================
bgn_enc_front   144,416  16,516      938
bgn_enc_solve   79,074   9,940       1,489
bgn_enc_pack    33,140   3,451       1,428
bgn_enc_disp    3,219    418         1,241
bgn_dma_rd      6,643    993         1,693
==============  =======  ==========  ======================

The data buffer RAM is a macro in this flow. make synth-enc synthesizes bgn_enc as a whole, and its figures are in the unit synthesis note.
