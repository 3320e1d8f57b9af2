==========================
Erwin-LDPC design review
==========================

1. Review of the architecture
=============================

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and recomputed its budgets. The
table lists each fault they could show, its fix and the test or run that
covers it. A second review of the plan found the cases of section 2.

.. list-table:: Faults found in the plan
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - With one block row (GF(4), Z = 8, mb = 1) the next iteration's group
       read APP and C2V before the previous group wrote them, because groups
       of the same layer were exempt from the interlock.
     - high
     - Stall on any pending scoreboard hit, whatever layer it came from.
     - ``formal-interlock`` proof (Z = 8 and 16, mb = 1 and 2); top-level ``mb1``
   * - 2
     - Early termination squashed the writes of groups in flight, their
       scoreboard entries never cleared, and the next job on that context hung.
     - high
     - Squash only the APP and C2V data writes. Scoreboard entries always
       retire at the write stage.
     - unit ``sched`` case ``squash_then_same_ctx`` (a squash followed by a
       second job on the same context); top-level ``early_term``
   * - 3
     - A GF(32) job followed by a GF(4) job lost a C2V record write, because the
       deeper GF(32) pipeline still wrote when the new job started.
     - high
     - When q changes between decodes, hold the new job's first issue until
       the previous job's last write retires.
     - unit ``sched`` case ``q_change_busy`` (q = 4, 32, 4, 32, 4, 32 back to
       back with both contexts busy); top-level ``gf32_switch_4_32_4`` and
       ``gf32_switch_32_4_32``, both contexts loaded and frames back to back
   * - 4
     - Without HARQ, an urgent frame waited for the decode in progress and then
       for a loaded normal job.
     - high
     - Bind a context at frame start. An urgent job preempts a context whose
       job has not started, and the preempted job completes with
       ``PREEMPTED``. Urgent jobs decode first.
     - unit ``jobq`` preemption and urgent cases; ``formal-jobq`` urgent order proof (k-induction); top-level ``preempt_no_harq`` (minimum build) and ``urgent_wait`` (both builds)
   * - 5
     - A frame dropped for a late descriptor left its job waiting forever, so
       the slot stayed live and its ring blocked.
     - high
     - A job with no frame within the frame timeout completes with
       ``FRAME_MISSING`` and frees its slot.
     - top-level ``job_no_frame``, ``cpl_ring_full`` and
       ``cpl_full_late_desc``, in which a full completion ring holds a slot
       until the frame of that slot's next job has been dropped
   * - 6
     - The APP update used the 6-bit V2C, so the APP never exceeded 126 and a
       shortened symbol could tie with another element.
     - medium
     - Carry the 8-bit V2C to the APP update. Only the check-node copy
       saturates to 6 bits.
     - top-level ``punct_short`` and ``gf32_punct_short``; unit ``cnu`` and
       ``cnu-smoke``; ``make fer``, the frame error rate study of the
       fixed-point model
   * - 7
     - Repeats and retransmissions added raw costs and saturated at 255,
       erasing a symbol with large but informative costs.
     - medium
     - Normalize every incoming vector before adding and every sum before
       saturating.
     - top-level ``repeats`` and ``harq_saturate``; ``formal-harq`` saturation proof; unit ``harq``
   * - 8
     - An OFFSET write during a decode made the regenerated old C2V differ from
       the message sent.
     - medium
     - Latch the offset per job at dispatch.
     - top-level ``offset_mid``
   * - 9
     - The two-word read at the circulant wrap addressed word 18 of a 144-symbol
       column instead of word 0.
     - medium
     - The second word is w+1, or word 0 at the column's last word. Write
       enables and scoreboard lanes wrap the same way.
     - unit ``qmem``, every shift at Z = 8, 144 and 160
   * - 10
     - With HARQ, a context went only to a job whose frame was complete, so
       every frame paid a 122-cycle load.
     - medium
     - Bind a context at frame start and write the frame straight into it.
     - top-level ``latency`` and ``latency_harq`` (the frame's process in
       use, and a short first transmission of E = 400), which fail a frame
       over 1,200 cycles. The measured figures are in section 4 of the
       README
   * - 11
     - The urgent bound assumed a 10-iteration GF(4) decode in progress, but a
       cap-31 or GF(32) job can take about 7,400 cycles.
     - medium
     - The bound is the decode time of the job in progress, given as a formula
       in the specification (section 7.5).
     - top-level ``urgent_wait`` with a cap-31 GF(4) decode in progress, both builds, and ``urgent_wait_gf32`` and ``urgent_wait_gf32_max`` with a cap-31 GF(32) decode of the team code and of a Z = 32, mb = 6 code in progress, default build
   * - 12
     - Stage 0 formed the mod-Z address, looked up the scoreboard and fanned out
       the stall in one cycle, about 2 ns.
     - medium
     - Form the next group's addresses a cycle ahead.
     - ``make synth`` on the last release's RTL: no scheduler path is among
       the worst paths of either build. ``make synth-border`` on that RTL
       meets the clock in ``erw_sched`` with 16 ps to spare and half the
       period outside every port. ``make pnr-erw_sched`` on the release RTL
       meets setup and hold at both corners

2. Second review of the plan
============================

These cases were found by reading the plan and the requirements. Each was
settled in the specification and, where the part is built, in the design.
The table lists them.

.. list-table:: Cases of the second review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 13
     - A frame that arrived after its job had timed out was taken by the next
       job on the same slot, and every later frame of that slot went to the
       wrong job.
     - high
     - Descriptors and ``TUSER`` carry a 4-bit sequence number. A frame starts
       a job only when slot and number match, and a frame with an older
       number is dropped.
     - top-level ``older_seq``; unit ``jobq`` sequence cases
   * - 14
     - With HARQ, an urgent frame that started while a context drained lost the
       context to a ready normal job and waited for two decodes.
     - high
     - An urgent frame reserves the next free context from its acceptance, and
       a ready urgent job preempts a loaded lower-class job that has not
       started.
     - top-level ``urgent_drain``; unit ``jobq`` urgent reservation case
   * - 15
     - A frame corrected in its last allowed iteration was reported as failed,
       because the decision changed in that iteration.
     - medium
     - When a decision changed in the last iteration, one check-only pass with
       writes suppressed sets the status.
     - unit ``sched`` cases of the check-only pass ending in success and in failure, and of cap 1; top-level ``cap_fail``
   * - 16
     - A HARQ retransmission with a length error overwrote the stored sums, so
       the next retransmission combined with corrupted values.
     - medium
     - A length error marks the process invalid, and its next frame starts from
       zero vectors with ``harq_reset`` set in the record.
     - top-level ``harq_length``; unit ``harq`` process state cases
   * - 17
     - Without HARQ, a normal frame waiting for a context blocked an urgent
       frame behind it, which then waited for two decodes.
     - high
     - While an urgent job awaits its frame, a lower-class frame that finds no
       context is dropped and its job completes with ``PREEMPTED``.
     - unit ``jobq`` case of the lower-class drop while an urgent job waits; top-level ``urgent_head_min`` (minimum build)

3. Changes to the architecture
==============================

The design departs from the architecture where building it showed a plan that
could not work as written. Each change keeps the stated targets, and the table
gives its reason and the runs that cover it.

.. list-table:: Changes made while building
   :header-rows: 1
   :widths: 4 30 30 18 18

   * - #
     - Planned
     - Built, and why
     - Cost
     - Covering test or run
   * - 18
     - GF(32) C2V records share the GF(4) record banks, and a GF(32) group
       is read over its four beats from two banks.
     - Each GF(32) group's eight records are read whole at the group's beat 0
       from two banks of their own (24 words of 5,000 bits each). The old C2V
       of any column is regenerated from every delta row of its check's
       record, so beat 0 already needs the eight records whole, and a read
       spread over the four beats would reach beat 0 too late. Change 32
       later moved these records into the eight lane tiles.
     - about 164 kbit of register file and 10,000 flops (the record hold
       register) more than planned. Each bank is tiled from 109 register
       files of 32 x 46 bits, 218 in all with a quarter of their rows
       unused, about 18,000 um² against about 6,000 um² for the GF(4) store
     - unit ``c2v32`` and ``cnu32`` against the model; the twelve GF(32)
       top-level cases and ``gf32_timing``

4. Review of the GF(32) record banks
====================================

The separate GF(32) record banks of change 18 were reviewed after they were
built, by a reviewer who had no part in the change. Cases of the next visit
of a check, the read and write of one address, the record hold, early
termination, two contexts and q switching were worked through and raised no
fault. The table gives the one finding, on the stated cost.

.. list-table:: Finding of the record bank review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 19
     - The cost given for change 18 was wrong. The planned shared store
       already held 192 GF(32) records of 1,250 bits (240 kbit), so keeping
       the GF(4) store of 120 x 1,368 bits beside two GF(32) banks of
       24 x 5,000 bits adds about 164 kbit, and the record hold register
       about 10,000 flops. In macros each bank takes 109 register files of
       32 x 46 bits, with 8 of every 32 rows unused.
     - low
     - The cost of change 18 is restated. The bank shape stays, because no
       shape wastes less. A bank needs only 24 words, every one-read
       one-write register file has at least 32, and a record set of 5,000
       bits must leave in one read, so each macro gives at most one word
       per read and the width alone sets the macro count. Tiles of 64 x 64
       bits need 79 macros per bank at about twice the area, and flops
       would take more area still.
     - ``make synth-unit UNIT=erw_c2v`` before the lane tiles of change 32:
       218 register files of 32 x 46 bits (17,966 um²) for the GF(32) banks
       and 22 of 128 x 64 bits (6,054 um²) for the GF(4) store, in a unit of
       59,167 um². The lane tiles were not synthesized as a whole store
       again, and their count of 248 register files follows from the
       wrapper's rule (section 5 of the README)


5. Check-only pass without scoreboard marks
===========================================

The check-only pass of row 15 issued its groups like a decoding iteration,
so its layers stalled on each other at every layer boundary. A frame whose
decode ran the pass took 1,001 cycles, over the 993 cycles that 4 Gb/s
allows, and the decode-time bound of the plan's budget left the pass out.
The pass writes nothing, so its groups now neither set nor clear scoreboard
bits and wait only for the writes of the last iteration. The change is given
below.

.. list-table:: Change to the check-only pass
   :header-rows: 1
   :widths: 4 30 30 18 18

   * - #
     - Planned
     - Built, and why
     - Cost
     - Covering test or run
   * - 20
     - The check-only pass issues and marks its reads like an iteration.
     - Check-only groups leave the scoreboard alone, so the pass stalls
       only on the last iteration's writes. The decode-time bound of the
       interface specification (section 7.5) is restated, 993 cycles for
       the GF(4) team code at I = 10.
     - none
     - ``throughput_e400`` and ``throughput_punctured`` (977 cycles per
       frame, both builds); unit ``sched`` ``decode_time``;
       ``formal-interlock`` and ``formal-interlock-gf32``

The change was reviewed after it was built, by a reviewer who had no part
in it. Codes with mb = 1 and 2 at Z = 8 in both fields, the next job on
either context after a pass with q changing both ways, a stop with groups of
the pass in flight, a reset in mid-pass, a scoreboard clear over symbols
that a group of the pass also reads, GF(32) beats, and the reported result
and iteration count were worked through and raised no fault in the design.
The table gives the findings.

.. list-table:: Findings of the check-only pass review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 21
     - The specification said that the pass issues without a stall after its
       first group. With Z = 8, nb = 4 and mb = 3, layer 0 on columns 0 and
       1 and layers 1 and 2 on columns 2 and 3, cap 2, layer 1 of the pass
       waits ten cycles for the write of layer 2 of the last iteration. The
       design waits, and a design built to the sentence would read stale
       decisions.
     - medium
     - The sentence is replaced by the issue rule that the design and the
       bound use.
     - ``make unit-sched`` and ``formal-interlock``, whose interlock check
       covers every group of the pass; no unit case times this code's pass
       issue by issue
   * - 22
     - The restated bound is not tight and counts no hand-off between
       decodes. At the ports a decode is offered only when none runs, and
       the next one starts two cycles after a completion, so a decode at the
       bound would give 995 cycles per frame.
     - low
     - None. Decodes of the team code measure at most 975 cycles in
       ``make unit-sched`` and frames at most 977, within 993.
     - ``decode_time``; ``throughput_e400`` and ``throughput_punctured``
   * - 23
     - The README gave the old GF(32) bound of 1,541 cycles and older
       figures.
     - low
     - The README gives the new bound and figures.
     - ``make unit-sched`` (``decode_time``)
   * - 24
     - The unit case ``throughput_gf4`` never runs the pass, so the unit
       test measures no frame period with it.
     - low
     - None. The top-level throughput cases of frames that run the pass
       measure it in both builds.
     - ``throughput_e400``, ``throughput_punctured``

6. Physical partition into tiles
================================

The APP memory and the C2V store were too large to lay out as single units,
so they were split into repeated tiles, and every bus of the decode path
between units was made to leave from a register of its producer. The plan of
this change was reviewed before it was built, by a reviewer who had no part
in it, who hunted budget and border faults. The table gives the findings.

.. list-table:: Findings of the partition review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 25
     - GF(32) beat slot p takes block column 8b+p in beat b. A shell that
       routes beats between 32 bank tiles and the check-node units carries
       about 164,000 port bits, and a register on each of its sides adds
       two cycles to D32, and to D if GF(4) data crosses it too (about
       1,043 cycles per frame against 993).
     - high
     - The routing stays inside the tiles. Each GF(32) symbol is split by
       entry across the four banks of its quad, so slot p is four tile
       outputs joined by wiring, and the GF(32) h permutation and its
       inverse moved into the GF(32) check-node unit (change 30).
     - unit ``qmem`` and ``cnu32``; the GF(32) top-level cases,
       ``gf32_timing`` and the ``throughput`` cases; ``make pnr-<unit>`` of
       ``erw_qmem_bank``, ``erw_qmem_rdsel``, ``erw_qmem_hdsel`` and
       ``erw_c2v_lane`` (section 4.2 of the README, where the lane tile
       misses BC hold)
   * - 26
     - The plan still allowed D up to 15 with a margin. With the check-only
       pass, D = 14 gives a bound of 1,026 cycles and about 1,010 measured,
       both over 993.
     - medium
     - D = 13 is stated with no margin. The tiles keep the GF(4) read and
       write stages of the single APP memory, and every register added at a
       border replaced logic of an existing stage.
     - the ``throughput`` cases, which fail a frame over 993 cycles
   * - 27
     - GF(4), early termination on, mb = 1, nb = 2, Z = 160: the next
       iteration's first group issues in the cycle after the last group of a
       successful iteration. Added registers on the success flag or on the
       squash could let that group's write through, and the job would report
       success on a word that was not checked.
     - medium
     - The tiles register the write strobe at the same stage as the single
       APP memory did, and no register was added on the flag's path, so the
       squash reaches the cells as before. The scheduler derives its issue
       gap from the flag's lag, a parameter of one cycle, and asserts that
       the flag reaches the squash before any later write
       (``a_flag_before_write``, ``a_stop_squash``).
     - top-level ``et_g20`` in both builds (success after the first and the
       second iteration against the model, section 5 of the README);
       ``make unit-sched``
   * - 28
     - With registers on both sides, a border's data path is clock-to-output
       plus the top's wire, 30 to 60 ps at the fast corner. A tile clocked
       100 ps after its producer captures a value a cycle early, while both
       unit layouts pass hold.
     - medium
     - The port budget file states the clock skew allowed between units and
       derives the minimum port delays from it. The README states it as an
       assumption on the top's clock tree.
     - hold figures of ``make pnr-<unit>`` under the stated skew
   * - 29
     - A GF(32) HARQ load of 1,024 symbols was estimated at 256 cycles, so an
       urgent GF(32) job loaded from its process after a short decode might
       miss a bound of the decode in progress plus 200 cycles.
     - medium
     - None needed. The process load moves 2,048 bits a cycle and takes
       about 130 cycles for 1,024 GF(32) symbols, and the case met the
       bound of section 7.5 of the interface specification.
     - top-level ``urgent_gf32_load``. The frame goes to its process only,
       the testbench checks one load into a context while the other decodes
       (``expect_load``), and the wait is 131 cycles against a bound of 923

The tiles and borders departed from the architecture in the ways given in
the table. Each row gives the plan as written and the case in which it
fails, what was built, its cost and the runs that cover it.

.. list-table:: Changes made with the tiles
   :header-rows: 1
   :widths: 4 28 28 18 22

   * - #
     - Planned, and its failing case
     - Built
     - Cost
     - Covering test or run
   * - 30
     - The bank tiles permute every GF(32) symbol by its coefficient h on
       the read and invert it on the write. A bank tile holds only a
       quarter of each GF(32) symbol (row 25), and the permutation moves
       entries across quarters, so no tile can apply it. A tile of a quad
       of banks would keep the symbols whole, but carries about 15,000
       port bits with the intake's word writes, the process loads and the
       word reads.
     - The GF(4) permutation stays in the bank tile. The APP memory returns
       and takes GF(32) symbols in stored order, and the GF(32) check-node
       unit permutes its input in a first stage of its own and inverts the
       permutation on its output, with coefficients that the scheduler
       sends from registers.
     - The GF(32) APP read takes 3 cycles and the GF(32) check-node unit
       18, so DEC32_WB stays 21.
     - unit ``cnu32`` against its own vectors, with the permutation
       functions checked against the model; the GF(32) sweeps of unit
       ``qmem`` in stored order; the GF(32) top-level cases and
       ``gf32_timing``; ``make pnr-erw_cnu32``
   * - 31
     - ``erw_qmem`` is split into 32 bank tiles and one shell, which keeps
       the load sequencing, the hard-decision select and the GF(32) beat
       routing. As one unit the APP memory came to about 4.5 million cells
       in its last border run, far past one layout run of about 600,000
       cells and 8,000 port bits, and its write path from the write stage
       missed in layout. The beat routing fails as row 25 gives, and the
       word-read and hard-decision selects alone have about 63,000 port
       bits, too many for one shell.
     - ``erw_qmem`` is a wrapper of wiring only around 32
       ``erw_qmem_bank`` tiles, eight ``erw_qmem_rdsel`` shells (one per
       word read port and pair of slots) and four ``erw_qmem_hdsel``
       shells (40 symbols each). Every strobe and address is registered in
       the tile, the process load included. One layout of bank 0 stands
       for all 32 tiles.
     - A register for every strobe and address in each tile, so the cell
       writes of a process load move a cycle later, and the read latency
       of change 35.
     - unit ``qmem`` on the wrapper and its tiles in both builds (every
       shift at Z = 8, 144 and 160, and the GF(32) sweeps);
       ``make test-llrin``, whose intake and output unit run on the APP
       memory; every top-level case; ``make pnr-erw_qmem_bank``,
       ``make pnr-erw_qmem_rdsel`` and ``make pnr-erw_qmem_hdsel``;
       ``make synth-border`` of the two shells
   * - 32
     - ``erw_c2v`` is one unit with the record banks of change 18 and a
       record hold register. Its ports toward the eight check-node units
       and the scheduler come to about 30,700 bits, nearly four times what
       one layout run holds.
     - ``erw_c2v`` is a wrapper of eight ``erw_c2v_lane`` tiles. Each tile
       holds its lane's 120 GF(4) and 24 GF(32) records in 31 register
       files, registers the issue and write strobes and the record write
       before they reach the register files, and regenerates its lane's
       old messages from their output. Beats 1 to 3 of a GF(32) group use
       the word that the register file keeps on its output after the
       beat-0 read, which replaces the record hold register.
     - 248 register files against 240 by the wrapper's rule (section 5 of
       the README). The GF(32) old C2V arrives C2V_RD_LAT32 = 4 cycles
       after issue, and the GF(4) old C2V still APP_RD_LAT = 3.
     - unit ``c2v32`` and ``cnu-smoke`` (``c2v_smoke``); the GF(4) and
       GF(32) top-level cases; ``make pnr-erw_c2v_lane``, which misses BC
       hold (section 5 of the README)
   * - 33
     - Buses between units may leave through logic. Each side of a border
       is timed against half the period and the top's wire by neither, so
       such a path can miss at the top while both unit layouts pass. On the
       last release the worst paths of the default build's synthesis were
       border paths of this kind, and so was the miss of the intake's
       border run (section 4.1 of the README).
     - Every bus of the decode path between units leaves a register of its
       producer, and a strobe that reaches many banks or macros is
       registered again in each tile. The intake drives its frame end,
       encoder start, HARQ writes and load port from registers, so it has
       no path from an input port to an output port. The output unit sends
       its hard-decision requests from registers, and the job queue
       registers the frame timeout inside itself. The word and
       hard-decision reads of change 35 are an exception, and so are the
       outputs of the code table and the encoder that section 5 of the
       README lists, which are off the decode path.
     - Every added register replaced logic of an existing stage, so the
       decode loops keep D = 13 and D32 = 22.
     - ``make pnr-<unit>`` of every unit and tile except ``erw_harq``
       under the port budget file, some on earlier commits (section 4.2 of
       the README);
       ``make synth-border`` under the same budgets, repeated on this
       release only for the two select shells; ``formal-streams``; the
       ``throughput`` cases, which fail a frame over 993 cycles as D = 14
       would give (row 26)
   * - 34
     - The block's reset synchronizer releases every register of the block
       directly. The release fans out across every unit in one cycle, and
       no unit layout times the part of it on the top's wires, so its
       recovery at 575 MHz is checked nowhere.
     - Each unit and tile releases its reset through one register stage of
       its own behind the block's two, so the release is a one-cycle path
       inside its layout, where recovery and removal are timed.
     - Every unit leaves reset a cycle later, so the AXI4-Lite readies rise
       at the fourth rising edge after ``rst_ni`` rises, and the first input
       frame reaches the stream head at the fifth at the earliest (interface
       specification, section 3). The equivalence step runs with plain controls, and in
       simulation a unit whose reset starts low takes it at the first clock
       edge (section 5 of the README).
     - recovery and removal in ``make pnr-<unit>``; ``make netlist-reset``
       on the netlists of both builds; top-level ``reset_first_edge``
       (a write, a read and an input beat offered for the fifth edge after
       three resets), ``reset_first_cycle``, ``reset_mid_decode``,
       ``reset_mid_stream`` and ``reg_reset``, with the testbench's reset
       assertions (``reset_quiet``, ``reset_ready``) in every case
   * - 35
     - Word reads of the intake and hard-decision reads of the output unit
       take one cycle. Through the bank tiles the data of such a read
       crosses two borders, from the tile to a select shell over 32 tiles
       and from the shell to the reader. A bus must leave a register of its
       producer (change 33), and one cycle leaves no place for the shell's
       register.
     - A read passes the tile's registered address and read select, and
       the shell's output register, in two cycles (LR_RD_LAT and DR_RD_LAT
       of 2). The intake registers read words as they arrive, before any
       arithmetic. The output unit decides a read a cycle before it leaves,
       so its request register adds no latency, and counts the bits in
       flight against its accumulator.
     - A cycle more on every such read. The data leaves the tile from its
       read select, not from a register, so the tile's side is held to half
       the period in its layout (section 5 of the README). A register on
       the tile's output as well would make three cycles.
     - ``make test-llrin``, which runs the intake and the output unit on
       the APP memory and returns the model's decisions DR_RD_LAT cycles
       after each drain request; unit ``qmem``; ``formal-streams``; every
       top-level case; ``make pnr-erw_qmem_bank``,
       ``make pnr-erw_qmem_rdsel`` and ``make pnr-erw_qmem_hdsel``

7. Later review: shared code-table row port
===========================================

The scheduler and the encoder each have a row port of the code table, which
grants its memory port a cycle ahead (section 5 of the README). The change
was examined after it was built, by working cases through cycle by cycle and
by a testbench of the code table and the encoder with scheduler-like row
loads on the other port, whose cases then went into the encoder unit test
(rows 36 and 37). Requests of both
ports in the same cycle from idle, a scheduler request in a cycle granted to
the encoder, the end of the encoder's grant at row mb − 1, a length error
that withdraws a granted encoder request, window block reads, block writes
and commit reads meeting row reads of either port, a write to the entry of
an encode job (refused by the lock for the whole job), a reset with the
encoder granted and a request in the first cycle after reset raised no fault
in the design. The scheduler's port waited at most one cycle in a row and
the encoder's at most seven. Every one of 1,434 scheduler rows and 137
encoder rows, among them encoder fires followed at once by a scheduler fire,
was the row asked for. The table gives the two findings, both in the
interface specification.

.. list-table:: Findings of the row port review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 36
     - Section 8.10 of the interface specification bounds an encode job by
       T_enc with only the streams ready, but a decode row load that meets
       the encoder's row reads holds the encoder for the rest of the load
       plus one cycle, up to seven cycles at mb = 6. A team GF(32) encode
       (S = 91) whose first row request meets the four-row load of a team
       GF(32) decode takes 145 or 146 cycles against 141, and 148 behind a
       load of six rows. A team GF(4) encode behind the load of a team
       GF(4) decode takes 127 or 128 cycles against 125. The wait is as old
       as the shared port, but the grant a cycle ahead adds a cycle to it
       and leaves the GF(32) team code no margin.
     - medium
     - Section 8.10 of the interface specification now states that T_enc
       holds while no decode reads code table rows, and that such a load
       delays the encode job by at most its rows plus one cycle. The README
       row on the shared row port says the same.
     - ``make test-enc``, case ``row_load_sweep``. Team GF(4) and GF(32)
       encode jobs meet decode row loads of three, four and six rows that
       start from two cycles before to four cycles after the encoder's first
       row request. Each job is checked against T_enc plus the load's rows
       plus one cycle, or T_enc without a load. The case gives the figures
       above, and ``make measure-enc``
       prints the worst of each code (131 cycles for GF(4) and 148 for
       GF(32), both behind six rows).
   * - 37
     - Section 7.5 says that a decode's row read waits at most once for each
       row that the encoder reads during the decode. An encode frame of one
       beat with TLAST, taken in the cycle of the encoder's first row
       request while the scheduler is idle, is a length error, and the code
       table still grants the next cycle to the encoder, which no longer
       asks. A decode accepted in that first cycle asks in the next and
       waits one cycle, while the encoder reads no row. Because the
       scheduler keeps the port for the rest of its row load once served, a
       decode waits at most one cycle in all.
     - low
     - Section 7.5 now says that a decode waits at most one cycle, when the
       first read of its row load meets a cycle granted to the encoder.
     - ``make test-enc``, case ``len_err_row_load``. A frame of one beat
       with TLAST is taken in the encoder's first row request cycle of each
       team code, and a decode row load of three, four or six rows starts in
       that cycle or the next. The scheduler's port waits one cycle when the
       load starts in the next cycle and none otherwise, the encoder reads no
       row, and every row returned on either port is the one asked for.

8. Later review: HARQ store pipeline
====================================

The plan's section on the physical partition was reviewed again for the HARQ
store and the load of a ready job. The store was then re-pipelined: a write
is taken into a two-entry skid register whose ready leaves a register, the
row-busy check runs on the skid head against the rows issued in the last
``HARQ_CTX_LAT`` cycles, and each of eight regions (one row select of every
process) registers its requests, its write data, its read row and its load
row, so no signal fans out across the store or is gathered across it within
one cycle. ``HARQ_CTX_LAT`` went from 7 to 11. A reviewer with no part in
the change then worked it through cycle by cycle (rows 40 and 41). Two
writes to one row on one port and on both ports, GF(4) writes to other lanes
of a row in flight, writes to rows of one macro group in consecutive cycles,
a full skid with valid held, ready falling with data held, GF(32) writes, a
load beside writes to another process and its last rows, a reset with writes
in flight, and the order of the combined rows toward the intake raised no
fault in the data. The table gives the findings.

.. list-table:: Findings of the HARQ store review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 38
     - An urgent GF(32) job of 1,024 symbols, ready in its process only,
       behind the smallest GF(4) decode (Z = 8, mb = 1, cap 1, bound 53
       cycles) must be loaded and started within 253 cycles. At the 1,024
       bits per cycle that the specification stated, the load alone takes
       256 cycles.
     - medium
     - The store already loaded eight rows (2,048 bits) per cycle.
       Section 8.7 of the interface specification now states that rate,
       4·nb cycles for GF(32) plus a start of at most 8, and section 7.5
       says from which edge the urgent wait is counted.
     - top-level ``urgent_gf32_load_tiny`` on both simulators, which checks
       the load, the decode in progress at the frame's last beat and the
       wait against 253 cycles; the HARQ unit test holds a 486-row load to
       eight rows a cycle after a start of at most 8 cycles
   * - 39
     - The row-busy compare behind the store's write ready ran from the
       intake's row register through every stage in flight to the intake's
       beat enable in one cycle, an input-to-output path through the store
       under a stated split of the border. A plainly registered ready would
       fall a cycle late and let a write read a row whose combine is still in
       flight.
     - medium
     - A two-entry skid register at the write input with its ready from a
       register, the row-busy check on the skid head against its own list of
       rows in flight, and the assertion ``a_read_after_write``. The split
       left the port budget file.
     - ``make pnr-erw_harq`` and ``make synth-border``; the HARQ unit test's
       case of back-to-back writes to one row from both ports and to one
       macro group under backpressure, which counts each condition it
       reaches; the top-level ``harq_store_*`` cases
   * - 40
     - The plan says that no row is read while a write to it is in flight.
       A GF(4) write to lanes 5 to 7 of a row reads the row while a write to
       lanes 0 to 4 of the same row is in flight, in 94 to 107 reads of a
       unit test run, and the assertion looked only at shared lanes.
     - medium
     - The rule is restated per lane, because a row-wide wait of about ten
       cycles on every split word would stall the stream on misaligned
       frames. A row is read only after every earlier write of a lane it
       shares, or of a GF(32) vector, has reached the macro, and the lanes
       outside the write come from the newest write of the row. The
       assertion now also counts a GF(32) write in flight.
     - ``make test-harq``, which follows every write to its macro and fails
       on a stale lane, a context row sooner than ``HARQ_CTX_LAT`` or more
       writes held on a port than the intake's queue holds
   * - 41
     - The HARQ unit test allowed 130 cycles for a 486-row load, four rows a
       cycle, against the eight that the specification states.
     - low
     - The bound is eight rows a cycle plus a start of 8 cycles.
     - ``make test-harq`` (64 cycles measured)

9. Later review: early-termination rules
========================================

The rules of section 7.6 of the interface specification were reviewed in the
plan, before they were built. The reviewer worked U and change sequences
through the precedence of the rules, the cap and the syndrome stop, and the
timing of the rule decision against the write squash. The descriptor had
only 10 reserved bits for the 23 bits of rule settings, so the descriptor
names one of three rule sets held in registers (``et_set``, bits 51:50, and
``ET_SET1`` to ``ET_SET3``), each latched when the job is dispatched. The
table gives the findings.

.. list-table:: Findings of the early-termination review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 42
     - Stall rule, W = 2, early termination off, U = 5, 0, 0, 0 and no
       decision changing from iteration 2: at the end of iteration 4 no new
       minimum was reached for two iterations, so the rule fired and a
       converged frame was reported as a stall failure with U = 0.
     - high
     - No rule fires in an iteration with U_i = 0.
     - top-level ``et_stall`` (a frame that converges with early
       termination off and the stall rule on, against the model); unit
       ``sched`` case ``rule_zero_unsat``
   * - 43
     - Threshold rule, I_T = 3, T = 0: layer 0 reads two unsatisfied checks
       in iteration 3 and its writes correct them, so the APP at the end of
       the iteration is a codeword, but U_3 = 2 and the rule reported a
       failure that the same frame avoids with the rule off.
     - medium
     - When a rule fires in an iteration in which a decision changed, the
       check-only pass decides the status, as at the cap, and a pass reports
       success with the rule named in the record.
     - top-level ``et_threshold`` and ``et_gf32`` (threshold at iteration 1
       with the check-only pass succeeding and failing, against the model);
       unit ``sched`` cases ``rule_threshold`` and ``rule_before_cap``
   * - 44
     - The plan said a decode with a rule on is never longer than with it
       off. With the rule's decision one register after the success flag,
       GF(4) with mb = 1, nb = 2, Z = 160 and cap 31 gains one cycle at each
       of 30 iteration boundaries.
     - low
     - Restated: a job with a rule on may issue the first group of each
       iteration one cycle later where no interlock wait covers it, at most
       cap − 1 cycles, and every decode stays within the formula of section
       7.5 at its cap (section 7.6).
     - unit ``sched`` cases ``decode_time_rules`` and ``rule_free_boundary``;
       top-level ``et_g20_rules``, whose jobs carry a latency bound from the
       decode time of the iterations they ran

10. Later review: release 1.1 changes
=====================================

The changes of release 1.1 were reviewed after they were built by a reviewer
who had no part in them. They are the bank tile's input registers taken
without the input valid as enable, the encoder bound T_enc counted at the
ports with the next encode frame taken in the cycle of the encoder's record,
the testbench's encoder measures at the ports, the identification register
at version 1.1 with the rule carried in the job queue's event and one
package function for the latency step, and the read of the HARQ tap's side
queue. The changes were merged on one copy of the tree and run there. The
table gives the findings.

.. list-table:: Findings of the release 1.1 review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 45
     - The top-level case ``enc_tput`` now measures jobs alone, and for each
       code it sends the frame of the first such job as soon as the read data
       of its descriptor is taken. The first beat is taken at the edge after
       the one at which the descriptor is taken into the job table, and the
       frame head is answered after the descriptor check, two cycles later than
       for a job that already awaits its frame. The GF(4) code with Z = 16,
       nb = 6 and mb = 2 (T_enc = 37) then takes 38 cycles, the team GF(32)
       code at S = 91 takes 149 against 149 and the team GF(4) code 132 against
       133. The jobs whose frames come 32 cycles after the read take 36, 147
       and 130. Section 8.10 of the interface specification put no condition on
       the descriptor, so the bound failed. The list run counts the case as a
       known failure only because the list of known failures still holds it for
       the old question of which edges T_enc counts.
     - medium
     - Section 8.10 now starts the count at the edge at which the frame
       reaches the stream head, or at the third
       edge after the one at which the descriptor is taken into the job table
       when that is later, the edge at which the job answers its frame head.
       ``enc_tput`` measures jobs alone and back to back against T_enc and
       checks that each job alone was taken as section 8.1 describes. It
       starts its count of a job alone one edge earlier than section 8.10,
       at the second edge after the descriptor's entry, so its bound is one
       cycle stricter than the specification's. It left the list of known
       failures.
     - top-level ``enc_tput`` on both simulators. GF(4) team code 131, 130
       and 131 cycles (alone behind its read, alone, back to back) against
       133, GF(32) team code at S = 91 148, 147 and 148 against 149, Z = 16
       37, 36 and 37 against 37, Z = 8 29, 28 and 29 against 30
   * - 46
     - Section 8.8 said that the encoder is free again in the cycle that writes
       the completion record of its job, and the packet end stage of section
       8.10 said that the job queue writes the record in the cycle after the
       packet end. The encoder is freed, and the next encode frame taken, in
       the cycle in which the record enters the four-entry completion queue. In
       ``enc_tput`` the next frame of the Z = 16 code was answered in the cycle
       of that push, ``AWVALID`` of the record rose two cycles later and
       ``BVALID`` nine cycles after that. While the completion ring is full the
       record stays in the queue and the next encode job runs.
     - low
     - Sections 8.8 and 8.10 now say that the record enters the internal
       completion queue, from which it is written to the ring.
     - top-level ``enc_tput`` on the simulator with a probe of the record push,
       ``AWVALID`` and ``BVALID`` of the first back-to-back job of the Z = 16
       code
   * - 47
     - The bank tile now takes the process load, word write, decode write and
       issue data in every cycle, but three strobes of other units still enable
       registers in each of the 32 tiles. ``iss_valid_i`` enables ``rd_ctx_q``,
       ``lr_valid_i`` enables ``lr_ctx_q``, ``lr_q32_q`` and the two read rows
       ``lr_row_q``, and ``dr_valid_i`` enables ``dr_ctx_q``, ``dr_q32_q`` and
       ``dr_beat_q``, 17 flip-flops per tile in all. The aim that no strobe
       fans out across all tiles in one cycle is therefore not met, although
       the large loads are gone.
     - low
     - No RTL change. The 17 flip-flops per tile stay enabled by the three
       valids, and the README does not name them yet. None of them is among
       the latest paths of the default build's layout estimate in
       ``make synth``. Its list of the worst endpoint of each unit instance,
       with an ideal clock, holds ``dr_beat_q`` into a select shell at
       −80.7 ps.
     - ``make synth`` of the default build, ``make synth-border`` and
       ``make pnr-erw_qmem_bank``

The reviewer also worked the cases below through the changes and found them
consistent. In the bank tile every data register that lost its enable, and the
single copy of the read rows and word write addresses that replaced the copies
per context, is read only in the cycle after its input valid and beside the
valid registered in that cycle. A block reset in the cycle a load's data
arrives clears the valids, a process load into one context while the other
decodes meets its own valid only, and a GF(32) load right after a GF(4) load
still takes the load mode flags, which the change left alone. In the job queue
the next encode frame is taken while the encoder finishes only when no context
pushes a record and the completion queue has room, so the encoder's record is
pushed in that cycle, and a head that pushes a record of its own is never
taken as an encode frame. Back-to-back jobs of different codes, an encode
frame behind a decode frame and a length error followed by a new encode job
start the encoder in its idle state. The team codes give
T_enc = 72 + 6 + 31 + 24 = 133 cycles for GF(4) and 100 + 8 + 17 + 24 = 149
for GF(32) at S = 91, which is 29.9 Gb/s and 13.7 Gb/s of information at
575 MHz, and the eight port stages add up to the constant's growth from 16.
Back-to-back packets ended 131, 148, 37 and 29 cycles apart against 133, 149,
37 and 30. The package function ``lat_step`` was proved equal to the step it
replaces for every count and flag value by a SAT check of a miter, which
covers the carry into the upper half and saturation, and each of its five uses
keeps its own run and load conditions. The rule leaves the job queue in the
event record on the same edge and from the same record as the separate
register did, so a rule and the completion it belongs to arrive together. The
identification word 0xE7110007 (0xE7110000 in the minimum build) agrees
between the package, the header, its check, the model and the hand-written
cases. The new read of the HARQ tap's side queue selects the same entry as
before for every pointer value from 0 to 11, which are all that the pointer
reaches, and reads 0 for the others. No mutant row names a line that the
changes removed or moved.

The changes were run on the simulator and in the unit tests, on one tree that
holds all of them. On the first merge 48 top-level cases of the default build
(the encoder, HARQ load, GF(32) switch, reset, latency, rule and register
cases) passed except ``enc_tput``, and ``make test-jobq``, ``test-qmem``,
``test-enc``, ``test-llrin`` and the four proofs of ``formal-jobq`` passed.
After the last changes of the tile and of ``enc_tput``, 26 of these cases and
``make test-qmem`` were run again with the same results, and 9 cases of the
minimum build (identification, registers, resets, latency and rules) passed.
``make test-csr`` and ``test-jobq`` passed on the change of the identification
register and the event alone. The other top-level cases, the Verilator
top-level lists, coverage, mutants, the other proofs, synthesis, layout and
the equivalence step were not run, so the intake's routed netlist was not
checked.
