Unit synthesis
==============

Every unit can be synthesized and timed on its own with ``make synth-<unit>``. The run maps the unit onto the ASAP7 RVT standard cells at the slow corner, times it at 400 MHz with OpenSTA and prints one line with the cell count, the cell area, the worst setup slack and the run time. The target fails when Yosys or OpenSTA fails or when either figure is missing from their reports.

The flow needs Yosys with the read_slang frontend, OpenSTA as ``sta`` and gunzip on the path, and the ASAP7 platform of the OpenROAD flow scripts. FLOW_HOME names the flow directory that holds platforms/asap7. The make default is /opt/orfs/flow, and it can be overridden on the command line or in the environment.

Flow
----

syn/synth_unit.tcl reads the unit's file lists with SYNTHESIS, BGN_ICG_CELL and BGN_RAM_MACROS defined, runs generic synthesis on the flattened design and maps flip-flops with dfflibmap. ABC then maps the logic for a 2,500 ps delay target, buffers and sizes high-fanout nets, and leaves out the cells the platform marks as not for synthesis. The libraries are the slow-corner NLDM files of the AO, INVBUF, OA, SEQ and SIMPLE groups, uncompressed once into $(BUILD)/synth-lib.

syn/sta_unit.tcl reads the netlist with the same libraries and the RAM macro libraries and applies these constraints:

* a 2,500 ps clock on ``clk`` with an ideal clock network (a unit without ``clk`` is timed from inputs to outputs against a virtual clock),
* input and output delays of SYN_IO_DELAY_PS, 0 ps unless set,
* no timing from ``rst_n``, and no recovery or removal checks at the asynchronous set and reset pins, because resets are not buffered before placement.

The reports land in $(BUILD)/synth-<unit>: synth_stat.txt, sta_paths.txt (the five worst paths) and sta_worst.txt.

Note that there is no placement and no wire load, so the slack shows the logic depth and fanout of the unit and not its wiring. The IO delays of 0 ps leave a path that crosses a unit boundary to be timed at the top level.

Memories and clock gates
------------------------

bgn_ram_1p and bgn_ram_1r1w keep arrays of up to 4,096 bits as flip-flops. A larger array is tiled onto fakeram7 macros (one-port) or fakeregfile macros (two-port) by bgn_ram_1p_macro and bgn_ram_1r1w_macro. The tiling picks the macro whose tiles take the smallest footprint with a 2 um halo, and the fewest macros on a tie. Words are split across banks by the high address bits and the read data is selected by the bank of the last read. A fakeram macro changes its read data on every access, so the data of a one-port RAM is only valid in the cycle after its read. bgn_clk_gate becomes the library cell ICGx1 in synthesis.

The fakeregfile library does not define a read of the word that is written at the same edge, so bgn_ram_1r1w_macro never presents one to a macro. We keep the behaviour of the flip-flop form instead:

* When a read and a write of one word meet and the word is not buffered, the read takes the old word from the macros and the write is parked in a one-entry buffer. The previous entry goes to the macros in its place.
* A read of the parked word is served from the buffer and reads no macro.
* Any other write goes straight to the macros and drops a buffered copy of its word.

A macro is therefore accessed only in a cycle with a request to the wrapper, and read data holds until the next read as before. The buffer adds WIDTH + ADDR_W + 2 flip-flops to every tiled two-port RAM and is not reset, like the macro contents. It also puts a comparison of the read and write addresses and a 2:1 select in front of the macro write port, which adds to the path of a late write address.

Adding a unit
-------------

A fragment syn/<unit>.mk sets SYN_TOP_<unit> and SYN_FILELISTS_<unit> (root-relative file lists), optionally SYN_DEFINES_<unit>, and appends <unit> to SYN_UNITS. syn/common.mk carries the rule and the column accumulator, the widest shared primitive.

Results
-------

The figures below come from the run named in the first column on the current RTL. A run takes several minutes for a large unit, so we run them outside CI.

================  ============  ========  ============  ======================  ========
make target       top           cells     area (um2)    worst setup slack (ps)  run time
================  ============  ========  ============  ======================  ========
synth-llr         bgn_llr       205,040   25,306        +802.1                  1,604 s
synth-col_acc     bgn_col_acc   118,937   14,078        +1,682.0                239 s
synth-cmd         bgn_cmd       197,500   22,780        +272.9                  232 s
synth-reg         bgn_reg       23,319    3,011         +1,216.0                45 s
================  ============  ========  ============  ======================  ========

Every unit in the table meets 400 MHz at the slow corner without changes. bgn_llr has 10,663 flip-flops. Its worst path runs from the die table through the LLR lookup and the half sort into the first pipeline register. The run times were measured on a shared machine and vary with its load.

The area column leaves out the RAM macros. bgn_cmd holds 144 fakeregfile_64x64 macros (33,023 um2), 18 for each of the eight read pages, and bgn_reg holds 15 fakeregfile_128x64 macros (4,128 um2) for the five copies of the code table.

The worst path of bgn_cmd starts at ``hdd_pg_rd_addr``, finds the page and column, and runs through the collision compare of the macro wrapper into the write address of a page macro. Two nets on it each drive 18 to 20 macro pins unbuffered and take about 600 ps apiece, because ABC does not see the load of a macro pin. Its slack therefore moves by hundreds of picoseconds with the mapping, and the path must be timed again once those nets are buffered. At the instance level it is also longer by the adder with which bgn_hdd forms the address after its last register. The worst path of bgn_reg runs from the status of a completion in the statistics event stage through the saturating add of its counter.

Whole instance
--------------

``make synth-top``, or its alias ``make synth``, synthesizes bgn_top with every unit of ``rtl/bgn_top.f`` and their RAM macros. It uses the unit script and constraints above, so the instance is timed at 400 MHz at the slow corner with an ideal clock and 0 ps port delays.

While the top's file lists carry no CNU lane, the instance is synthesized flat into $(BUILD)/synth-top-flat. With the soft engine in, a flat run would be several million cells, because one bgn_cnu_lane is already about 208,000 cells and the instance has sixteen. That is far beyond two hours of Yosys and ABC and more memory than the shared build machine has. The target then keeps the lanes as hierarchy and makes two runs:

* synth-top-lane synthesizes and times bgn_cnu_lane alone, as ``make synth-cnu`` does,
* synth-top-rest synthesizes bgn_top with every bgn_cnu_lane instance read as a black box (the slang option ``--blackboxed-module``) and times the rest of the instance.

The instance line adds the lane's figures once for every black-box instance that the rest netlist contains. TOP_SYN_HIER=0 or 1 on the make command line forces either form.

Note that a path which enters or leaves a lane is cut at the black box in the rest run and sees only the 0 ps port delays in the lane run, so it is not timed end to end. OpenSTA reads no parameter overrides, so they are removed from the black-box instances before timing, and the netlist as Yosys wrote it is kept as netlist_params.v.

The target prints one line for each part and fails when a run fails or a figure is missing from its reports:

============  =================================================================
line          content
============  =================================================================
flat          bgn_top, when the lists carry no lane
bgn_cnu_lane  one lane
bgn_top rest  the instance without its lanes
instance      rest plus the lane figures times the number of lane instances
============  =================================================================

Each line gives the cell count, the number of RAM macros, the standard-cell area, the macro area and the worst setup slack. The macro area is read from the fakeram and fakeregfile libraries, because the Yosys area covers standard cells only. The slack of the instance line is the worse of the two runs. Per-unit figures come from the unit targets, since a flat netlist no longer shows which unit a cell belongs to.

One run has been made, flat, on the instance before the soft engine entered its file lists (the command unit, registers, fast path, syndrome unit, output path, encoder and power unit):

==============  ==========  ======  ====================  ===================  ===================================
run             cells       macros  cell area (um2)       macro area (um2)     worst setup slack (ps)
==============  ==========  ======  ====================  ===================  ===================================
synth-top-flat  690,061     193     81,971                34,207               -67,602.5
==============  ==========  ======  ====================  ===================  ===================================

The run took 3,018 s with a peak of 2.9 GB. Every one of the worst paths starts at the synchronized reset, which drives 11,592 loads through one unbuffered inverter before placement and also reaches data pins through the clock-enable and clear logic. The slack therefore measures that net and not the data paths, and no data-path figure of the instance is established by this run. The instance with the soft engine has not been synthesized.
