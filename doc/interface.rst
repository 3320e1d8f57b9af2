=========================================
Erwin-LDPC interface specification
=========================================

1. Overview
===========

Erwin-LDPC decodes quasi-cyclic non-binary LDPC codes over GF(4) and GF(32)
that software loads into a run-time code table. Software places job
descriptors in rings in system memory and rings a doorbell. The block fetches
each descriptor, takes the job's frame of LLR vectors from the input stream,
recovers the mother-code word from the rate-matched frame, decodes it in one
of two decode contexts with a layered trellis EMS decoder, streams the
information hard decisions on the output stream and writes a completion
record back to memory. An encode job takes information bits on the same input
stream and returns the systematic codeword on the output stream.

The block has one clock (``clk_i``) and one asynchronous active-low reset
(``rst_ni``). The reset is released synchronously inside the block.

The build options below are fixed when the block is built. The file list
``rtl/erw_top.f`` gives the default build. The file list
``rtl/erw_top_min.f`` gives the minimum build, which is the same list with the
define ``ERW_MIN_BUILD``.

.. list-table:: Build options
   :header-rows: 1

   * - Option
     - Default build
     - Minimum build
     - Effect when absent
   * - ``HAS_GF32``
     - 1
     - 0
     - A code with q = 32 is refused on commit.
   * - ``HAS_HARQ``
     - 1
     - 0
     - No HARQ buffers. Frames go straight into a decode context.
   * - ``HAS_ENC``
     - 1
     - 0
     - Encode descriptors complete with status ``DESC_INVALID``.

2. Ports
========

Every port other than ``rst_ni`` is synchronous to ``clk_i``. The table lists
the ports of ``erw_top``.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port group
     - Signals
     - Width
     - Notes
   * - Clock and reset
     - ``clk_i``, ``rst_ni``
     - 1
     - ``rst_ni`` is asynchronous, active low
   * - AXI4-Lite subordinate
     - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - address 16, data 32
     - registers and code table window, ``*prot`` ignored
   * - AXI4 manager
     - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - address 32, data 128, ID 4
     - descriptor reads and completion record writes
   * - LLR stream in
     - ``s_axis_tvalid_i``, ``s_axis_tready_o``, ``s_axis_tdata_i``, ``s_axis_tuser_i``, ``s_axis_tlast_i``
     - data 512, user 8
     - one frame per job, ``TLAST`` on the last beat
   * - Bit stream out
     - ``m_axis_tvalid_o``, ``m_axis_tready_i``, ``m_axis_tdata_o``, ``m_axis_tuser_o``, ``m_axis_tlast_o``
     - data 256, user 8
     - one packet per decoded or encoded job
   * - Interrupt
     - ``irq_o``
     - 1
     - level, high while an enabled cause is set

The AXI4 manager issues single-beat transfers only, with these attributes:

- ``*len`` = 0, ``*size`` = 4 (16 bytes) and ``*burst`` = INCR
- ``*id`` = 0, ``*cache`` = 0b0011 and ``*prot`` = 0
- ``WLAST`` set and every bit of ``WSTRB`` set on each write beat

It expects responses in order and ignores ``BID``, ``RID`` and ``RLAST``.
Read data and write responses with any ``*resp`` other than OKAY are errors
(section 9).

On both streams ``TUSER[3:0]`` is the stream slot and ``TUSER[7:4]`` is the
job sequence number (sections 8.2 and 8.3). The input stream carries them on
every beat, and the block samples them on the first beat of a frame. The
output stream drives them on every beat.

3. Reset
========

While ``rst_ni`` is low, and for three clock cycles after it rises, every
valid and ready output of the block is low, so no port accepts or offers a
transfer. The AXI4-Lite readies rise at the fourth rising edge after
``rst_ni`` rises, so the first AXI4-Lite transfer can be accepted at the
fifth. ``s_axis_tready_o`` stays low until the first frame is answered
(section 8.3). A frame whose first beat is offered for the fifth edge, or
earlier, reaches the stream head at the fifth edge.

A reset abandons every job, frame, ring pointer and counter. Registers and
the code table return to their reset values (the code table entries become
invalid). An input frame that was partly received before the reset is not
resumed, and the next beat on the input stream after the reset is taken as
the first beat of a new frame.

A reset abandons every AXI4 transaction and output packet that is open. The
AXI4 manager's interconnect port and the output stream's sink must be reset
with ``rst_ni``, as AXI4 requires of both ends of an interface.

4. Data formats
===============

4.1 Fields
----------

GF(4) uses the polynomial x^2 + x + 1 and GF(32) uses x^5 + x^2 + 1. Bit i of
a symbol is the coefficient of x^i. Addition is XOR.

4.2 LLR vectors
---------------

An LLR vector holds one 8-bit cost per field element, element a in byte a.
Lower cost means more likely. Only differences within a vector matter. A GF(4)
vector takes 32 bits (16 per beat) and a GF(32) vector 256 bits (2 per beat).
Frame symbol f occupies beat f div V at bit offset (f mod V) times the vector
width, where V is 16 for GF(4) and 2 for GF(32). A frame of E symbols
(section 6) has ceil(E / V) beats, and the unused part of the last beat is
ignored.

4.3 Output bits
---------------

The output packet of a decode job holds the hard decisions of the K
information symbols (section 6) in index order, packed contiguously LSB
first, log2(q) bits per symbol. It is cut into 256-bit beats, and the last
beat is padded with zeros and carries ``TLAST``. A GF(4) job with K = 3,456
takes 27 beats.

4.4 Information bits
--------------------

The frame of an encode job holds the K = Km − S information symbols
(sections 5.1 and 6) in index order, packed contiguously LSB first,
w = log2(q) bits per symbol. Symbol i occupies bits [w·i, w·i + w) of the
frame, and frame bit b is bit b mod 512 of beat b div 512. A frame has
ceil(K·w / 512) beats. The unused part of the last beat is ignored. The
shortened positions are not sent and are encoded as zero. The team's GF(4)
code (section 5.1) at S = 0 takes 14 beats, and the team's GF(32) code at
S = 91 takes 7.

4.5 Codeword bits
-----------------

The output packet of an encode job holds the N − S transmitted symbols of
the mother codeword in index order: the K information symbols as received,
then the mb·Z parity symbols. The S shortened positions are left out, and
puncturing does not apply. The packing is that of section 4.3, so the packet
has ceil((N − S)·w / 256) beats. The team's GF(4) code at S = 0 gives 31
beats, and the team's GF(32) code at S = 91 gives 17.

4.6 Internal soft format
------------------------

Every stored soft vector is normalized, so its smallest cost is zero. It is
kept as its hard decision z and the q−1 deltas D[e] = cost(z xor e), 8 bits
each, saturating at 255. Rate recovery takes z as the lowest index holding
cost zero. The decoder takes the lowest such index of the permuted vector
(section 7.2, step 10), so after a decoder write z is h⁻¹ times that index,
which can differ from the lowest index of the stored vector when costs tie.

5. Codes
========

5.1 Code entries
----------------

A code entry describes a quasi-cyclic parity-check matrix of mb block rows and
nb block columns of Z x Z circulants. Each block is either absent or holds a
shift s (0 to Z−1) and a nonzero coefficient h. Check r of block row l meets
symbol (r + s) mod Z of block column j with coefficient h, so the symbol index
is n = j·Z + ((r + s) mod Z). A word c is a codeword when every check gives
sum over n of h·c_n = 0 over GF(q). The last mb block columns are parity, so
the mother code has N = nb·Z symbols and Km = (nb − mb)·Z information
positions.

The examples of this specification use the team's two codes. The GF(4) code
has Z = 144, nb = 27 and mb = 3 (N = 3,888, Km = 3,456), and the GF(32) code
has Z = 32, nb = 29 and mb = 4 (N = 928, Km = 800) and is sent with S = 91
shortened symbols.

A commit is refused unless every rule below holds. Blocks in columns at or
beyond nb and in rows at or beyond mb are ignored.

.. list-table:: Code entry rules
   :header-rows: 1

   * - Field
     - GF(4)
     - GF(32)
   * - Z
     - 8 to 160, multiple of 8
     - 8 to 32, multiple of 8
   * - nb
     - 2 to 32
     - 2 to 32
   * - mb
     - 1 to 6, less than nb
     - 1 to 6, less than nb
   * - N = nb·Z
     - at most 3,888
     - at most 1,024
   * - blocks per row
     - at least 2 in each of the mb rows
     - at least 2 in each of the mb rows
   * - present block
     - shift below Z, coefficient 1 to 3
     - shift below Z, coefficient 1 to 31

5.2 Commit and lock
-------------------

An entry is valid after a successful commit. A write to the header or a block
of an entry clears its valid and refused bits. A commit checks the rules of
section 5.1 and sets either valid or refused. A refused commit also sets the
interrupt cause ``CODE``.

An entry is locked while any job that refers to it is in the job table
(section 8.1), from the validation of its descriptor to the write of its
completion record. A descriptor fetched but not yet validated does not lock
its entry. A write to any word of a locked entry, its commit word included,
gets SLVERR and has no effect. Reads are always allowed. A commit answers
after its checks, and ``BVALID`` rises at most mb + 6 cycles after the edge
that takes the later of its write address and data, plus one cycle for each
row read of a decode or of the encoder that it meets, and later when a code
table read is already open. When the entry becomes locked while a commit runs,
the commit gets SLVERR and has no effect. A write to ``CODE_CMD`` with bit 0
clear has no effect. When a code table write and the validation of a
descriptor that names the same entry fall in the same cycle, the validation
goes first and the write gets SLVERR.

5.3 Encodable codes
-------------------

An entry is encodable when its parity part is a block staircase. Parity
block column j (block column nb − mb + j) must hold blocks in block rows j
and j + 1 and in no other row, except the last one (j = mb − 1), which holds
a block in row mb − 1 only. Row 0 therefore meets parity column 0 alone, and
row l > 0 meets parity columns l − 1 and l. The commit of section 5.2
decides encodability along with validity, and an encode descriptor on an
entry that is not encodable is invalid. A code that is not encodable can
still be decoded.

The encoder solves the parity one block row at a time. For block row l, with
info syndrome u_l[r] = sum over the information blocks (s, h) of the row of
h·c[j·Z + (r + s) mod Z], parity column l with block (s_l, h_l) in row l and,
for l > 0, parity column l − 1 with block (s', h') in row l,

  p_l[(r + s_l) mod Z] = h_l⁻¹ · (u_l[r] + h'·p_(l−1)[(r + s') mod Z])

for every check r. The result is the unique codeword with the given
information part.

6. Rate matching
================

A frame carries E symbols read from a circular buffer over the mother
codeword. With S shortened and P punctured symbols:

- K = Km − S is the number of information symbols delivered.
- Shortened symbols are the last S information positions, n in [Km − S, Km).
- Punctured symbols are the first P positions, n in [0, P).
- The buffer holds the remaining L = N − S − P positions in increasing order.
  Buffer index b maps to n = P + b when P + b < Km − S, else to n = P + b + S.
- Frame symbol f (0 to E−1) is buffer index (k0 + f) mod L, so frame symbols
  beyond L are repeats.

Rate recovery normalizes every received vector and adds the vectors received
for one position in frame order. After each addition the running sum is
normalized, then each entry saturated at 255. It fills each shortened position
with a certain zero symbol (cost 0 for element 0 and 255 for every other
element), and fills punctured and unsent positions with a zero vector (all
costs 0, hard decision 0).

Every position that a frame does not carry is written before the frame's
first symbol: the punctured and shortened positions, then, when E < L, the
unsent positions. The frame's symbols follow in frame order. Fill is written
at up to 16 GF(4) or 2 GF(32) positions per cycle. While the fill of an
accepted decode frame is written, the intake takes the frame's beats as it
has room for them, except the beat that completes the E symbols, which it
takes only after the last write of the fill has been issued. At most that
write, which leaves for the APP memory 7 cycles after its issue for GF(4)
and 8 for GF(32), is therefore left after the last input beat, whatever E,
S, P and k0 are.

With HARQ built, the running sum of a position can start from a HARQ process
vector instead (section 8.7).

The descriptor fields must satisfy 1 ≤ E ≤ 16,384, S ≤ Km − 1,
P ≤ Km − S and k0 ≤ L − 1, or the job is invalid.

7. Decoding
===========

7.1 Schedule
------------

Block row l of the code is layer l. One iteration runs layers 0 to mb−1 in
order, and within a layer the checks in groups of eight (checks 8g to 8g+7).
The result equals strictly sequential layered decoding. The scheduler's
interlock stalls any group that would read a symbol whose update is still in
the pipeline.

7.2 Check and variable update
-----------------------------

The exact arithmetic is given below. It follows the trellis EMS with an extra
column of "Low Latency T-EMS decoder for Non-Binary LDPC codes" (section III),
with nr = 2, nc = 1 or 2 per job, and the layered min-max schedule of
"Low-complexity Check Node Processing for Trellis Min-max Nonbinary LDPC
Decoding" (Algorithm 1), without its half-row approximation.

For a check m and each of its present columns p with symbol n and
coefficient h:

1. The permuted APP vector is U[a] = Q_n[h⁻¹·a]. Its hard decision is h·z_n.
2. The old C2V vector R_old (6-bit costs) is regenerated from the check's
   record (section 7.3), or is zero in the first iteration.
3. V2C[a] = U[a] − R_old[a]. The 8-bit V2C vector V8 is V2C minus its minimum,
   saturated at 255.
4. z_p is the lowest index with V8[z_p] = 0. The delta-domain input (equation
   (5) of the first reference) is dU_p[e] = min(V8[z_p xor e], 63) for e = 1
   to q−1. β is the XOR of z_p over the check's present columns.

The check node works on the delta rows e = 1 to q−1:

5. m1[e] is the smallest dU_p[e] over the present columns and idx1[e] the
   lowest column that holds it. m2[e] is the smallest over the other columns,
   and idx2[e] the lowest column that holds it.
6. The extra column (equation (10)) takes, for each e, the smallest of these
   candidates, in this order, a later candidate winning only when its sum is
   strictly smaller. Sums are compared at full precision.

   a. The single deviation m1[e] at column idx1[e].
   b. With nc = 2, for each pair of distinct nonzero rows a < b with
      a xor b = e, in increasing a: m1[a] + m1[b] at columns idx1[a] and
      idx1[b] when those differ, otherwise m1[a] + m2[b] at idx1[a] and
      idx2[b], then m2[a] + m1[b] at idx2[a] and idx1[b].

   dW[e] is the winning sum saturated at 63, and the configuration of e is the
   set of its deviating columns.
7. The output of column p for delta row e is given by equation (11) followed
   by the fill. Because nr = 2, this equals dW[e] when the configuration of e
   does not deviate in column p, otherwise m2[e] when idx1[e] = p, else
   m1[e]. Entry 0 is 0.
8. The offset clamp of equation (12) in cost form gives
   max(dV − δ, 0), where δ is the OFFSET register latched when the job is
   dispatched to the decoder.
9. The new C2V vector in the normal domain is R_p[e xor β xor z_p] = dV'_p[e].

The APP update of each column then follows:

10. U_new[a] = V8[a] + R_p[a], minus its minimum, saturated at 255. Its hard
    decision z' is the lowest index holding cost zero. The new APP symbol is
    U_new inverse-permuted, Q_n[c] = U_new[h·c], with hard decision h⁻¹·z'.

A check is satisfied as read when the XOR over its present columns of h·z_n,
the APP hard decisions read in step 1, is zero. A decision changed when the
hard decision of U_new differs from h·z_n for some present column.

7.3 Compressed check messages
-----------------------------

For every check the decoder keeps one record: for each e, dW[e], the
configuration's deviating columns (for a pair, the column of the lower row
first), m1[e], m2[e] and idx1[e], then z_p of every column and β. Steps 7 to 9 applied to the record regenerate every old C2V
vector of the check on its next visit. The offset is fixed for the whole job,
so a regenerated message always equals the message that was sent.

7.4 Termination
---------------

One iteration runs every layer once. After an iteration in which every check
was satisfied as read and no decision changed, decoding stops with success,
unless the descriptor disables early termination. Otherwise decoding stops at
the job's iteration cap. At the cap, when no decision changed in the last
iteration, the status is success if every check of that iteration was
satisfied as read. When a decision changed in the last iteration, the decoder
runs one extra pass over all layers with every write suppressed and reports
success if every check is satisfied in that pass. The reported iteration count
does not include this pass. A decode that does not succeed completes with
status ``DECODE_FAIL``, and its hard decisions are still delivered. A job
can also be stopped earlier by the rules of section 7.6.

7.5 Decode time
---------------

A group that reads a symbol written by an earlier group is issued at least
D cycles after that group, with D = 13 for GF(4) and D32 = 22 for GF(32). A
GF(4) group takes one issue cycle and a GF(32) group four, one per beat. The
first group of an iteration, or of the check-only pass, is issued no earlier
than two cycles after the last issue cycle of the iteration before it. The
check-only pass writes nothing, so its groups wait only for the writes of
the last iteration, never for each other. Every group of the pass is issued
no later than D cycles (D32 for GF(32)) after the last issue cycle of the
last iteration, or one issue slot after the group before it if that is later.
With G = Z/8 groups per layer and a job capped at I iterations, the time
from the acceptance of a decode to its completion, check-only pass included,
is at most

  T_dec = I·mb·(G + D − 1) + mb·G + 3·D cycles for GF(4),

  T_dec32 = I·mb·(4·G + D32 − 4) + 4·mb·G + 3·D32 − 3 cycles for GF(32).

The bounds assume that the code table serves the decode's row reads without
waiting. A decode reads its rows once, one per cycle from its start, and
keeps the code table until its last row. Its first read waits one cycle when
it arrives in a cycle that the code table has already given to the encoder,
so a decode can take one cycle more than its bound. A GF(4) job that follows a GF(32) job can take up to D32 cycles more,
because its first group waits for the last write of that job. The table below
gives the bounds for the team's codes and for the largest GF(32) decode. The
scheduler unit test (``make unit-sched``, case ``decode_time``) runs the team
codes at I = 10 against these bounds.

.. list-table:: Decode time bounds
   :header-rows: 1

   * - Code
     - I
     - Bound (cycles)
   * - GF(4) team code (Z = 144, mb = 3)
     - 10
     - 993
   * - GF(32) team code (Z = 32, mb = 4)
     - 10
     - 1,487
   * - GF(32), Z = 32, mb = 6
     - 31
     - 6,483

An urgent job (section 8.1) that arrives while both contexts are busy starts
decoding within the bound of the decode in progress plus 200 cycles, provided
no earlier urgent job is pending and the output stream is ready. The job
arrives at the edge that takes its frame's last input beat, where it becomes
ready, and the decode in progress is the one running at that edge. The wait
ends at the edge at which its decode starts.

7.6 Early-termination rules
---------------------------

A decode job can stop before its cap when it is not converging. The
descriptor's ``et_set`` field (section 8.2) names one of the three rule sets
``ET_SET1`` to ``ET_SET3`` (section 10), or none when it is 0. The set is
latched when the job is dispatched to the decoder, as ``OFFSET`` is. A set
holds the settings of three rules, and each rule is off while its setting is
0 (for the threshold rule, its iteration I_T, since T = 0 is a valid count),
so a job with ``et_set`` = 0, or whose set is all 0, decodes exactly as
section 7.4 states. Encode jobs ignore ``et_set``.

Iterations are numbered from 1. U_i is the number of checks of iteration i
that are not satisfied as read (section 7.2), counted once per check for
GF(32) too, so U_i is at most 960. C_i is 1 when a decision changed in
iteration i. The table gives the rules, each tested at the end of iteration
i.

.. list-table:: Early-termination rules
   :header-rows: 1

   * - Rule
     - Settings
     - Fires at the end of iteration i when
   * - stall
     - window W, 1 to 15
     - i > W, and U_j is not below min(U_1, ..., U_(i−W)) for every j from
       i − W + 1 to i
   * - threshold
     - iteration I_T, 1 to 31, and count T, 0 to 1,023
     - i = I_T and U_i > T
   * - frozen
     - count F, 1 to 15
     - i ≥ F and C_j = 0 for every j from i − F + 1 to i

At the end of iteration i the decoder takes the first of these that applies:

1. The syndrome stop of section 7.4, when early termination is enabled.
2. The cap of section 7.4, when i equals the job's cap, with its check-only
   pass.
3. A rule that fires, provided U_i > 0. No rule fires in an iteration with
   U_i = 0. When several fire at once, the first of stall, threshold and
   frozen stops the job.

The rules therefore never act in the iteration that reaches the cap, and a
success in the same iteration wins. They apply whether or not early
termination is enabled. When a rule stops a job in an iteration with C_i = 1,
the check-only pass of section 7.4 runs and the status is ``OK`` if every
check is satisfied in that pass. Otherwise the job completes with the status
of the rule (section 8.6). The output is the APP state at the end of
iteration i in every case: groups issued after that point write nothing, as
after a success.

The completion record (section 8.5) names the rule that stopped the job in
its ``rule`` field, also when the check-only pass then succeeded, and carries
U of the last iteration run in ``u_last``. ``iters`` counts the iterations
run, i included and the check-only pass not.

A job whose set has a rule on may issue the first group of each iteration
after the first one cycle later than section 7.5 states, where no interlock
wait covers that cycle, because the rules are decided one register after the
success flag. That is at most cap − 1 cycles per job, and the bounds of
section 7.5 hold for such a job as stated.

8. Jobs
=======

8.1 Descriptor rings
--------------------

Three descriptor rings (0 urgent, 1 normal, 2 background) and one completion
ring live in system memory. A job takes the class of the ring it was fetched
from, and urgent is the highest class. Each ring has a base address (16-byte
aligned), a size in entries (2 to 65,535), a head and a tail. Software
produces descriptors at the tail of a descriptor ring and writes the new TAIL
(the doorbell). The block consumes at the head. The block produces completion
records at the completion ring's tail, and software consumes them and writes
its HEAD. A ring is empty when head equals tail. The completion ring is full
when (tail + 1) mod size equals head. Entry i of a ring is at base + 16·i.

A fetched descriptor enters the job table, which holds at most one job per
stream slot (16 slots) until the job's completion record is written or
discarded. The block fetches descriptors only while ``CTRL.ENABLE`` is set and
the rings are not halted. It always fetches from the highest-priority
non-empty ring whose head descriptor can enter the job table. A descriptor
whose slot is still held by a live job waits at its ring head, and the lower
rings may be served meanwhile. Descriptor reads keep the same order. No read
of a lower-priority ring starts at the edge at which a ring's head descriptor
is taken while that ring holds a further descriptor, so the further
descriptor is read first.

A descriptor is taken into the job table at the rising edge at which
``RING_HEAD`` moves past it, and only a taken descriptor is run. While
fetching runs, no ring of higher priority is non-empty and no live job holds
its slot, that is the edge after the one at which its read data beat is
accepted. A descriptor
read is open from the rising edge that raises ``ARVALID`` up to and including
the edge at which its data beat is accepted. The block keeps at most one
descriptor read open at a time. A descriptor read that is open
when the rings halt or ``CTRL.ENABLE`` is cleared completes on the bus, but
its data is dropped and ``RING_HEAD`` stays on that descriptor, so it is read
again once fetching resumes. A write to ``RING_SIZE`` while such a read is
open empties the ring (section 10), and the descriptor is then never run.

When the rings halt at edge T (section 8.5), every descriptor that is not
taken at T is read again after the clear. This includes a descriptor whose
data beat is accepted at T. No descriptor read starts after T, but a read
whose ``ARVALID`` rises at T is open at T, so it completes on the bus and its
data is dropped.

Software can withdraw descriptors that are not taken by writing
``RING_TAIL`` back toward ``RING_HEAD``. Let W be the rising edge that raises
``BVALID`` for that write. A descriptor that is not taken at W and lies at or
after the new tail is not run, and it is read again, with the contents that
memory then holds, once the tail is moved past it again. This includes the
descriptor at ``RING_HEAD`` when the tail is written equal to the head. Its
read, if open, completes on the bus and its data is dropped, and
``RING_HEAD`` stays. A tail value that ``RING_HEAD`` has already passed at W
is taken as any other tail value, so the ring then holds the entries from
``RING_HEAD`` around to the new tail. Software that moves a tail back while
fetching runs should therefore clear ``CTRL.ENABLE`` first, read
``RING_HEAD``, and move the tail no further back than that head.

8.2 Descriptor
--------------

A descriptor is 16 bytes (one AXI beat), little-endian. The table gives its
fields.

.. list-table:: Descriptor layout
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``tag``
     - returned in the completion record
   * - 35:32
     - ``slot``
     - stream slot, 0 to 7 for decode (also the HARQ process), 8 to 15 for encode
   * - 39:36
     - ``seq``
     - sequence number, must match ``TUSER[7:4]`` of the frame
   * - 43:40
     - ``code``
     - code table entry
   * - 44
     - ``encode``
     - 1 for an encode job
   * - 45
     - ``harq_combine``
     - 1 to combine with the HARQ process contents, 0 to start afresh
   * - 46
     - ``et_disable``
     - 1 disables early termination
   * - 49:48
     - ``nc``
     - deviations per configuration, 1 or 2
   * - 51:50
     - ``et_set``
     - early-termination rule set, 0 for none, 1 to 3 for ``ET_SET1`` to ``ET_SET3`` (section 7.6)
   * - 60:56
     - ``cap``
     - iteration cap, 1 to 31
   * - 79:64
     - ``E``
     - frame length in symbols
   * - 95:80
     - ``k0``
     - buffer start offset
   * - 111:96
     - ``S``
     - shortened symbols
   * - 127:112
     - ``P``
     - punctured symbols

Reserved bits are ignored. A decode descriptor is invalid when its code entry
is not valid, its q is not supported by the build, nc is not 1 or 2, cap is
0, the slot does not suit the job kind, or E, S, P or k0 break the rules of
section 6.

An encode descriptor uses ``tag``, ``slot``, ``seq``, ``code`` and ``S``, and
ignores ``harq_combine``, ``et_disable``, ``nc``, ``et_set``, ``cap``, ``E``,
``k0`` and ``P``. It is invalid when its code entry is not valid, its q is not supported
by the build, the entry is not encodable (section 5.3), the slot is below 8,
S is above Km − 1, or the build has no ``HAS_ENC``.

8.3 Frames
----------

The input stream is consumed in arrival order. A frame is taken by the job in
the job table whose slot equals ``TUSER[3:0]``, whose sequence number equals
``TUSER[7:4]`` and which awaits its frame. A frame whose slot holds a waiting
job with another sequence number is dropped at once when its number is older,
that is when (job seq − frame seq) mod 16 is 1 to 7. Otherwise a frame that
matches no job waits at the head of the stream, and it is dropped and counted
FRAME_TIMEOUT + 1 edges after the edge F at which it reached the head.

The block reads ``TUSER`` of a frame's first beat while that beat waits at
the port, and it holds ``s_axis_tready_o`` low until it has answered the
frame by accepting or dropping it. A frame that waits at the stream head,
for a job, a context, the encoder or room for a record, therefore has none
of its beats taken, and its first beat is taken after the answer. The frame
reaches the stream head at edge F, the first edge that samples ``TVALID``
high with its first beat at the port, or the edge after the one at which the
intake ends the frame before it (section 9) when that is later.

A job whose frame has not started within the frame timeout completes with
status ``FRAME_MISSING``. The timer of a job starts at the third edge after
its descriptor is taken into the job table (section 8.1), where the descriptor
check ends, and counts the edges after that one. Its timer stops only while
the frame at the stream head waits for a context (section 8.4), for the
encoder (section 8.8), or for room for the record that its answer pushes
(section 8.5), and runs while a frame for no job waits there. A job whose
descriptor is taken at edge T and whose timer runs throughout times out at
edge T + FRAME_TIMEOUT + 3, and its record enters the internal completion
queue at the next edge when the queue has room and no earlier completion
waits (section 8.5). A FRAME_TIMEOUT of 0 disables both timeouts. The timers
keep counting while it is 0 and stop at their maximum, so a job that has
already waited longer than a timeout written later expires at once. A job
whose frame waited at the stream head at the edge before does not expire, and
keeps its frame. A job holds its slot until its completion record is written, so a full completion
ring keeps slots held.

A frame of an invalid job is consumed and dropped, and the job completes with
``DESC_INVALID`` when the drop is decided. If the frame does not arrive within
the frame timeout, the job completes with ``DESC_INVALID`` at the timeout.
A frame that reaches the stream head after that timeout, while the job's
``DESC_INVALID`` record still waits to enter the internal completion queue,
is dropped at once and not counted in ``CNT_DROPS``, and the job completes
once, with the record that waits.

A frame whose job timed out before the frame reached the stream head is
still that job's frame while the job's ``FRAME_MISSING`` record waits to
enter the internal completion queue (section 8.5). When the record enters
while the frame waits at the head for a context or the encoder, the frame
matches no job from then on. It is dropped and counted FRAME_TIMEOUT + 1
edges after F, or at the edge after the one at which the record enters when
that is later.

8.4 Contexts and priority
-------------------------

When a frame starts, its job is bound to a free decode context, or else to a
context that holds a loaded job of a lower class that has not started
decoding (preemption). The frame is then written straight into that context,
and with HARQ built also into its HARQ process. When both contexts are free,
context 0 is taken. When several contexts could be preempted, the one holding
the lowest class is taken, and among equals the one bound later. A decode
starts when its context is handed to the decoder, which happens only while no
other decode is in progress, and a context is never preempted after that.
Decodes start in the order their contexts were bound, except that an urgent
job goes first.

Without HARQ, a frame that finds no context waits at the stream head, and a
preempted job completes with status ``PREEMPTED``. While a fetched urgent job
awaits its frame, a lower-class frame at the stream head that finds no context
is consumed and dropped, and its job completes with ``PREEMPTED``.

With HARQ built, a decode frame that finds no context is accepted without
waiting for one and written into its HARQ process only. It waits only in the
cycle after a job becomes ready or takes a context from the ready set, while
the next ready job is chosen, so that it never takes a context ahead of a
ready job. The frame-missing timers pause in that cycle. Its job becomes ready
at the frame's end and waits in the process for a context. A preempted job
also becomes ready, in the cycle it is preempted, because its frame is
complete in its process. Status ``PREEMPTED`` is never reported in this build.
A ready job is loaded from its process into a context (section 8.7) and then
counts as a loaded job that has not started. Ready jobs are served by class,
urgent first, and within a class in the order they became ready. Jobs that
became ready in the same cycle are served by increasing slot.

A context that is free is given out in this order:

1. To an urgent job whose frame is being written into its process only. From
   the acceptance of its frame the job reserves the next context that comes
   free.
   A context taken this way stays reserved until the frame ends and is then
   loaded.
2. To the first ready job, unless a frame starts in the same cycle whose class
   is higher than that job's. A frame of the same or a lower class then finds
   no context.
3. To a frame that starts.

A ready urgent job that finds no free context preempts a context holding a
loaded job of a lower class that has not started decoding, choosing between
two such contexts as a frame does. A context that is loading from a process
is not preempted until its load ends. The preempted job keeps its process
contents and is loaded again later.

When a frame of a HARQ job ends with a length error, its process is marked
invalid (section 8.7).

8.5 Completion
--------------

After the last output beat of a decode job is accepted, the completion record
is written to the completion ring. A job that ends without output (an error)
completes when its error is found. Records are written in completion order.
While the completion ring is full, completions are held back, and the output
stream stalls once the internal completion queue is full.

For the completion order a job completes at one rising edge: a job with a
packet at the edge after the one that takes the last beat of its packet, a job
whose frame has a length error at the edge after the one at which the intake
ends the frame, a job whose frame timer reaches the frame timeout at that
edge, and a job ended by the answer to a frame head (a frame of an invalid job
dropped, a job preempted in a build without HARQ) at the edge that begins the
cycle of the answer. Records enter the internal completion queue one per cycle
in that order, those of jobs that complete at one edge in the order of
section 11. An answer that pushes a record is given only when the queue has
room for that record and no record of another job that completed earlier
waits to enter it. The waiting timeout record of the head job itself never
holds back the answer to its frame, and the frame of an invalid job is then
dropped without a record (section 8.3). A valid job whose frame is answered
before the record of its timeout enters the queue does not time out, and its
``FRAME_MISSING`` record is withdrawn. Without HARQ, the answer can still
push a record. When the frame
is dropped for a waiting urgent job, the job's ``PREEMPTED`` record takes the
place of the withdrawn one. When the frame starts by preempting another
job's context, the ``PREEMPTED`` record of that job does, and the head job is
decoded. Either answer waits for room and for earlier records of other jobs
as above.

Let T be the rising edge at which the write response of a record is accepted
(``BVALID`` and ``BREADY`` both high). The completion ring's ``RING_TAIL``,
``STATUS.IDLE``, ``ERR_INFO``, the counters and ``IRQ_STATUS`` all take the
values that include the record at the second rising edge after T (T + 2), and
``irq_o`` follows one edge later (T + 3). A register read returns the value
that the register held before the rising edge that raises ``RVALID``. A
record that is discarded while the rings are halted changes none of these.
``STATUS.IDLE`` falls at the third edge after the one at which a descriptor is
taken (section 8.1).

A record write whose response is SLVERR or DECERR is not a completion. The
failing record changes neither the completion ``RING_TAIL`` nor any counter,
nor ``ERR_INFO``, nor bits 0 to 2 of ``IRQ_STATUS``, and the job's slot is
freed at T. The rings stop fetching at once. ``STATUS.HALTED``,
``FATAL_INFO`` and ``IRQ_STATUS.FATAL`` take their new values at T + 2, and
``irq_o`` follows at T + 3 when ``FATAL`` is enabled, as for any other record
event. An error response on a descriptor read sets them at the same edges,
with T the edge at which the read data beat is accepted. While the rings are
halted, later completions write no record and change none of these registers.
``STATUS.HALTED`` returns to 0 at the edge at which the clear releases the
rings, and the next record is then written at the unchanged tail.

A completion record is 16 bytes (one AXI beat), with the fields given in the
table.

.. list-table:: Completion record layout (16 bytes)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``tag``
     - the descriptor's tag
   * - 39:32
     - ``status``
     - section 8.6
   * - 43:40
     - ``slot``
     - the descriptor's slot
   * - 47:44
     - ``seq``
     - the descriptor's sequence number
   * - 52:48
     - ``iters``
     - iterations run, 0 when not decoded
   * - 53
     - ``unsat``
     - 1 when the final decisions do not satisfy every check, 0 when not decoded
   * - 54
     - ``harq_reset``
     - 1 when ``harq_combine`` was set but the HARQ process was restarted from zero vectors (section 8.7)
   * - 55
     - reserved
     - 0
   * - 57:56
     - ``rule``
     - the rule that stopped the decode (section 7.6): 0 none, 1 stall, 2 threshold, 3 frozen
   * - 63:58
     - reserved
     - 0
   * - 95:64
     - ``latency``
     - cycles from the frame's last input beat to the end of the output, which the block marks one cycle after the last output beat is accepted, or 0 for a job without output. It stops at 2^32 − 1
   * - 105:96
     - ``u_last``
     - U of the last iteration run (section 7.6), 0 when not decoded
   * - 127:106
     - reserved
     - 0

A job whose frame has a length error completes at the edges that section 9
gives.

8.6 Status codes
----------------

The table gives every status code.

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - decoded with every check satisfied, or encoded
   * - 1
     - ``DECODE_FAIL``
     - decoded, some check unsatisfied
   * - 2
     - ``DESC_INVALID``
     - descriptor refused (section 8.2)
   * - 3
     - ``FRAME_LENGTH``
     - frame length differs from E, or ``TLAST`` early
   * - 4
     - ``FRAME_MISSING``
     - no frame within the frame timeout
   * - 5
     - ``PREEMPTED``
     - preempted in a build without HARQ
   * - 6
     - ``STOP_STALL``
     - decoded, stopped by the stall rule with some check unsatisfied
   * - 7
     - ``STOP_THRESHOLD``
     - decoded, stopped by the threshold rule with some check unsatisfied
   * - 8
     - ``STOP_FROZEN``
     - decoded, stopped by the frozen rule with some check unsatisfied

Statuses 2 to 5 are errors. A job that ends with status 1 or 6 to 8 is a
failed decode: its hard decisions are delivered as for ``DECODE_FAIL``.

8.7 HARQ processes
------------------

With HARQ built, the block keeps eight HARQ processes, one for each decode
slot (slot s uses process s). A process holds one soft vector in the format
of section 4.6 for each mother-code position n of the last code written into
it, up to 1,024 GF(32) or 3,888 GF(4) positions. A process is either valid or
invalid. After a reset every process is invalid. Without ``HAS_HARQ``,
``harq_combine`` is ignored and ``harq_reset`` is 0.

Every accepted frame of a decode job writes its process, whether the frame
goes straight into a context or into the process only. The vectors written
into the process are exactly the vectors written into the context, and the
decoder never writes the process. The vector of each position n is formed as
rate recovery describes in section 6, except that the running sum of a
position that is not shortened starts from a start vector instead of the
zero vector:

.. list-table:: Start vector of a position
   :header-rows: 1

   * - Descriptor and process
     - Start vector
     - ``harq_reset``
   * - ``harq_combine`` = 0
     - zero vector
     - 0
   * - ``harq_combine`` = 1, process valid, same q, Z and N as the frame that last wrote it
     - the process vector of position n
     - 0
   * - ``harq_combine`` = 1, process invalid, or q, Z or N differs
     - zero vector
     - 1

Every frame symbol for position n is normalized and added to the running sum
in frame order. After each addition the sum is normalized, then each entry
saturated at 255, so the sum never wraps. A position that the frame does
not carry (punctured, or not reached by the frame) keeps its start vector.
A shortened position always holds the certain zero symbol. For example, with
the GF(4) costs (0, 90, 200, 250) in the process and one received vector
(150, 160, 230, 240), the received vector is normalized to (0, 10, 80, 90),
and the sum (0, 100, 280, 340) saturates to (0, 100, 255, 255).

The contents a combining frame starts from are those that the previous frame
on the process left, at every position, including positions that frame did
not carry. Decoding, its outcome and the completion record leave the process
unchanged, so a later frame with ``harq_combine`` = 1 combines with the
vectors of the previous frame, not with the decoder's result.

A frame that ends without error makes its process valid and records its q, Z
and N. The process keeps its vectors in the order of the code's circulants, so
two codes of the same length but another Z do not share a process. A frame
that ends with a length error makes its process invalid, and its
``FRAME_LENGTH`` record carries the ``harq_reset`` bit that the table above
gives for the frame. A write of 1 to a bit
of ``HARQ_CLEAR`` (section 10) makes that process invalid. A frame that is
dropped (invalid descriptor, older sequence number, timeout) does not touch
the process. The ``harq_reset`` bit is 0 in every record of a job whose frame
was not accepted into a context or process.

A ready job is loaded from its process into a context at 2,048 bits per
cycle. A process row holds one GF(32) vector, or eight GF(4) vectors of one
block column, and eight rows are loaded per cycle. A GF(4) block column takes
20 rows whatever its Z, so a load takes ⌈20·nb/8⌉ cycles for GF(4) and 4·nb
cycles for GF(32), plus a fixed start of at most 8 cycles. The team GF(4)
code (nb = 27) therefore loads in at most 76 cycles, and a GF(32) code of
1,024 positions (nb = 32) in at most 136. The latency field of the record
counts the wait in the process and any load time, because it starts at the
frame's last input beat. It stops at 2^32 − 1 however long the job waits, as
for any other job.

8.8 Encode jobs
---------------

The block has one encoder, which holds one encode job at a time. A frame
for a valid encode job is accepted when the encoder is free, and otherwise it
waits at the stream head until the encoder has sent the packet of its
current job. While it waits, the frame-missing timers do not run.

An encode frame is handled this way in every build and whatever its class.
It is never dropped for a waiting urgent job, and it never takes a decode
context, even a free one, nor preempts one. With HARQ built it is not written
into a HARQ process either, because slots 8 to 15 have none, so it waits
where a decode frame would go to its process. A decode context therefore
never holds an encode job, and a preempted job, which returns to its
process, is always a decode job.

The encoder takes the information symbols one block column at a time and
adds each block of the column to the info syndrome of its block row. After
the last information block column it solves the parity of section 5.3 one
block row per cycle. The job is then ready for output, and its packet is
sent as section 8.9 orders it. The encoder is free again in the cycle in
which the completion record of the job enters the internal completion queue,
which is at the earliest the second cycle after the edge that takes the last
beat of the packet. The record is written to the completion ring from that
queue (section 8.5).

The completion record of an encode job is written after its last output
beat is accepted, with status ``OK``, ``iters`` 0, ``unsat`` 0,
``harq_reset`` 0, ``rule`` 0, ``u_last`` 0, and the latency defined for decode
jobs. An encode frame
with a length error completes with ``FRAME_LENGTH`` and sends no packet.

8.9 Output stream order
-----------------------

The output stream carries one packet at a time and never interleaves beats
of two jobs. A decode job is ready for output when its decode ends, and an
encode job when its last parity block row is solved. Packets are sent in the
order their jobs became ready. Jobs that became ready in the same cycle are
sent in this order: context 0, context 1, then the encoder. A packet starts
only in a cycle in which the internal completion queue has more free entries
than there are completed jobs whose records wait to enter it.

8.10 Encoder throughput
-----------------------

With the input stream and the output stream always ready, one encode job
takes

  T_enc = (nb − mb)·max(mb, ceil(Z·w / 256)) + 3·mb + ceil((N − S)·w / 256) + 22 cycles

at most, counted to the edge that takes the last beat of its packet, while
no decode reads code table rows. The count starts at the edge F at which its
frame reaches the stream head (section 8.3), or at the third edge after the
one at which its descriptor is taken into the job table (section 8.1) when
that is later. The job queue checks a new descriptor in the cycles up to that
edge, so it answers a frame head for the job no earlier than the cycle after
it, as for a frame that reaches the head there.

The first term gives each block column of the information part one cycle per
block, present or absent, or ceil(Z·w / 256) cycles when that is more,
because the encoder takes at most one input beat every two cycles once its
two input buffers are full. The second term counts three cycles per block
row: the encoder reads the mb rows of the code one per cycle before its first
block, solves one block row per cycle, and adds the parity of one row per
cycle to the packet. Eight cycles of the constant are the stages between the
encoder and the ports listed below. Without them, T_enc bounds the encoder
alone from its first input beat to its last output beat.

.. list-table:: Port stages of T_enc
   :header-rows: 1

   * - Stage
     - Cycles
     - Description
   * - Head decision
     - 1
     - The job queue answers the frame head in the cycle after the edge at
       which the frame reaches the stream head.
   * - Encoder start
     - 1
     - The intake registers the encoder start from the answer.
   * - Start taken
     - 1
     - The encoder registers the code header of the start.
   * - Setup
     - 2
     - The encoder computes the number of information symbols and then the
       frame length in beats.
   * - Input ready
     - 1
     - The encoder's input ready leaves a register, so the encoder takes the
       first beat one cycle after setup.
   * - Output FIFO
     - 1
     - Every beat of the packet passes the output stream's FIFO before the
       port.
   * - Packet end
     - 1
     - The job queue registers the end of the packet and puts the
       completion record into the internal completion queue in the next
       cycle, in which the next encode frame can be taken.

A job alone does not spend the packet end stage. Under the same conditions,
back-to-back encode jobs, whose frames wait at the stream head for the
encoder, end their packets no more than T_enc apart, counted from the edge
that takes the last beat of one packet to the edge that takes the last beat
of the next.

The team's GF(4) code (S = 0) takes at most 134 cycles per codeword and the
team's GF(32) code (S = 91) at most 151, which is 29.7 Gb/s and 13.5 Gb/s of
information at 575 MHz. The code table serves a decode's row reads first, so
a decode that starts its row reads during an encode job delays that job by
at most its mb rows plus one cycle. A frame waiting at the stream head for the
encoder delays every frame behind it by up to the rest of T_enc, or longer
under output backpressure.

9. Errors
=========

Every error case and its outcome is listed below.

.. list-table:: Error outcomes
   :header-rows: 1

   * - Case
     - Outcome
     - Interrupt cause
   * - invalid descriptor
     - its frame is consumed and dropped, the job completes with ``DESC_INVALID``
     - ``ERR``
   * - frame of more or fewer beats than ceil(E/V), or for an encode job than ceil(K·w/512), or ``TLAST`` early
     - beats up to ``TLAST`` are consumed and dropped, the job completes with ``FRAME_LENGTH``
     - ``ERR``
   * - no frame for a fetched job within the frame timeout
     - the job completes with ``FRAME_MISSING``
     - ``ERR``
   * - frame for no job within the frame timeout, or with an older sequence number
     - the frame is consumed and dropped, ``CNT_DROPS`` counts it (frames of invalid or preempted jobs are not counted there)
     - ``DROP``
   * - job preempted in a build without HARQ
     - the job completes with ``PREEMPTED``
     - ``ERR``
   * - decode failure
     - the job completes with ``DECODE_FAIL`` and its output
     - ``FAIL``
   * - decode stopped by a rule with some check unsatisfied
     - the job completes with the rule's status (6 to 8) and its output
     - ``FAIL``
   * - AXI error response on a descriptor read or record write
     - all rings halt, ``STATUS.HALTED`` and ``FATAL_INFO`` are set (section 8.5), jobs in progress finish but no record is written
     - ``FATAL``
   * - AXI-Lite write to a locked code entry, to a read-only or unmapped address
     - SLVERR, no effect
     - none
   * - AXI-Lite read of an unmapped address
     - SLVERR, data 0
     - none

A length error is found at the edge at which the intake, or for an encode job
the encoder, takes the beat with ``TLAST`` when it comes early, or the
frame's expected last beat when that beat has no ``TLAST``. The beats after
it are taken and dropped up to ``TLAST``. The record of an encode job then
enters the internal completion queue at the third edge after the one at which
the encoder takes the beat with ``TLAST``. That of a decode job enters at the
second edge after the intake ends the frame, which is the edge after the one
at which the intake takes ``TLAST``, or the second edge after it when
``TLAST`` comes early. The intake ends the frame later while it still writes
the symbols of the beats before the error, as it does after the last beat of a
frame without error. These edges hold while no earlier completion waits
(section 8.5).

The intake ends a frame, with or without a length error, no later than the
table below gives. The edges are counted from the edge that takes the beat
with ``TLAST`` at the port, or from the edge that ends the cycle in which the
frame head is answered when that is later. The bound of a decode frame comes
from repeats over a buffer of eight positions, because a repeated symbol
waits for the write of the symbol before it at the same position.

.. list-table:: Frame end
   :header-rows: 1

   * - Frame
     - Default build
     - Minimum build
   * - decode
     - 240
     - 80
   * - dropped
     - 2
     - 2

The encoder takes the beat with ``TLAST`` of an encode frame at most 89 edges
after the same starting edge, and the intake ends the frame at the next edge.

While the rings are halted, jobs that complete write no record and raise no
event, and only the first AXI error sets ``FATAL_INFO``. Writing 1 to
``IRQ_STATUS.FATAL`` clears the halt. The rings then resume from
their current heads, so a descriptor whose read failed is read again, and
the record that failed is not written again. ``FATAL_INFO`` keeps its value
after the clear until the next AXI error sets it again. A record write that
is already open when a descriptor read error halts the rings completes, and
when answered OKAY it moves the completion tail and counts as written.

10. Registers
=============

All registers are 32 bits wide at 4-byte aligned addresses. Byte strobes are
ignored, so a write replaces the whole register. The C header
``include/erw_regs.h`` gives the offsets and fields of this section and the
layouts of the descriptor and the completion record. The table lists the
register map.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0xE7110007, minimum build 0xE7110000
     - [31:24] 0xE7, [23:16] version 0x11, [2] ``HAS_ENC``, [1] ``HAS_HARQ``, [0] ``HAS_GF32``
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, descriptor fetching on
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x2
     - [0] ``HALTED``, [1] ``IDLE`` no live job, [2 + c] decode context c is
       bound, reserved, loading, decoding or sending its packet
   * - 0x000C
     - ``OFFSET``
     - RW
     - 1
     - [5:0] offset δ
   * - 0x0010
     - ``FRAME_TIMEOUT``
     - RW
     - 65,536
     - [23:0] cycles, 0 disables
   * - 0x0014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``CPL``, a completion record was written, whatever its status,
       [1] ``ERR``, [2] ``FAIL``, [3] ``DROP``, [4] ``FATAL``, [5] ``CODE``
   * - 0x0018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x001C
     - ``ERR_INFO``
     - RO
     - 0
     - last completion with an error status (2 to 5): [7:0] status, [11:8] slot, [15:12] seq
   * - 0x0020
     - ``FATAL_INFO``
     - RO
     - 0
     - [0] 1 for a record write, 0 for a descriptor read, [2:1] ring (3 for a record write), [5:4] AXI response
   * - 0x0024
     - ``HARQ_STATUS``
     - RO
     - 0
     - [7:0] process s valid, [15:8] process s holds a ready job without a context
   * - 0x0028
     - ``HARQ_CLEAR``
     - W, reads 0
     - 0
     - [7:0] write 1 to make process s invalid
   * - 0x0040 + 16·r
     - ``RING_BASE`` r
     - RW
     - 0
     - [31:4] base address, [3:0] read as 0
   * - 0x0044 + 16·r
     - ``RING_SIZE`` r
     - RW
     - 0
     - [15:0] entries
   * - 0x0048 + 16·r
     - ``RING_HEAD`` r
     - RO for r < 3, RW for r = 3
     - 0
     - [15:0]
   * - 0x004C + 16·r
     - ``RING_TAIL`` r
     - RW for r < 3, RO for r = 3
     - 0
     - [15:0]
   * - 0x0080
     - ``CNT_FRAMES``
     - RO, write clears
     - 0
     - jobs completed with ``OK``, ``DECODE_FAIL`` or a rule's status (6 to 8), encode jobs included
   * - 0x0084
     - ``CNT_ITERS``
     - RO, write clears
     - 0
     - sum of iterations of decoded jobs, those that ended with a rule's status included
   * - 0x0088
     - ``CNT_FAILS``
     - RO, write clears
     - 0
     - completions with ``DECODE_FAIL`` or a rule's status (6 to 8)
   * - 0x008C
     - ``CNT_LAT_MAX``
     - RO, write clears
     - 0
     - largest latency field of any completion
   * - 0x0090
     - ``CNT_DROPS``
     - RO, write clears
     - 0
     - dropped frames
   * - 0x0094
     - ``CNT_ERRORS``
     - RO, write clears
     - 0
     - completions with an error status (2 to 5)
   * - 0x0098
     - ``CNT_STOP_STALL``
     - RO, write clears
     - 0
     - completions whose ``rule`` field is 1 (stall)
   * - 0x009C
     - ``CNT_STOP_THRESHOLD``
     - RO, write clears
     - 0
     - completions whose ``rule`` field is 2 (threshold)
   * - 0x00A0
     - ``CNT_STOP_FROZEN``
     - RO, write clears
     - 0
     - completions whose ``rule`` field is 3 (frozen)
   * - 0x00B0 + 4·(s − 1)
     - ``ET_SET`` s, s = 1 to 3
     - RW
     - 0
     - rule settings of section 7.6: [3:0] stall window W, [7:4] frozen count F,
       [12:8] threshold iteration I_T, [25:16] threshold count T
   * - 0x4000 + 0x400·c
     - ``CODE_HDR`` c
     - RW
     - 0
     - [0] q32 (0 for GF(4)), [15:8] Z, [21:16] nb, [26:24] mb
   * - 0x4004 + 0x400·c
     - ``CODE_CMD`` c
     - W, reads status
     - 0
     - write [0] 1 to commit, read [0] valid, [1] locked, [2] refused
   * - 0x4100 + 0x400·c + 4·(32·l + j)
     - ``CODE_BLK`` c, l, j
     - RW
     - 0
     - [7:0] shift, [12:8] coefficient, [15] present

The version field of ``ID`` holds the major release in bits [23:20] and the
minor release in bits [19:16], so release 1.1 reads 0x11 (``ERW_ID_VERSION``
in the header). Release 1.1 adds the early-termination rules of section 7.6
and their registers to release 1.0.

Bit 2 + c of ``STATUS`` rises at the edge at which context c is given to a
job. For a frame that goes straight into the context, that is the edge that
answers its frame head, the edge after the one at which the frame reaches the
stream head when the job already awaits it. For a ready or reserving job it
is the edge of its claim (section 8.4). The bit falls at the edge at which
the job's completion record enters the internal completion queue, which is
at the earliest the second edge after the one that takes the last beat of its
packet. For a context reserved by a frame that ends with a length error, the
bit falls at the end of that frame.

Ring index r is 0 urgent, 1 normal, 2 background and 3 completion. A write to
``RING_BASE`` or ``RING_SIZE`` while ``CTRL.ENABLE`` is set gets SLVERR and
has no effect. A write to ``RING_SIZE`` resets that ring's head and tail to 0,
and bits [31:16] of the written value are ignored. A completion record whose
write is open at that moment still counts as written when it is answered
OKAY (counters, ``ERR_INFO`` and ``IRQ_STATUS.CPL``), but the completion
tail stays at 0.

The record writer takes the completion ring's ``RING_SIZE`` and ``RING_HEAD``
one cycle after the register. Let W be the rising edge that raises ``BVALID``
for a write of either register. A record write whose ``AWVALID`` rises at
W + 1 or earlier is started on the values before the write, so room that a
new ``RING_HEAD`` gives is used from W + 2 on. After a ``RING_SIZE`` write of
the completion ring, no record write starts at W + 1 or W + 2.
A write of a ``RING_TAIL`` (or completion ``RING_HEAD``) value not below the
ring's size gets SLVERR and has no effect, and the whole 32-bit value is
compared. Sizes 0 and 1 are accepted and leave the ring unusable, so a
completion ring of either size holds every record as a full ring does.
Counters saturate at their maximum. Unused register bits read as 0. Address
bits [1:0] are ignored. Addresses in the code window that hold no word of
section 5 are unmapped.

A ``HARQ_CLEAR`` write that sets the bit of a slot whose job is in the job
table (from the fetch of its descriptor to the write or discard of its
record) gets SLVERR and has no effect on any process. Bit s names process s
and decode slot s only, so a job of encode slot 8 + s never refuses it. ``HARQ_STATUS`` changes
at the rising edge after the event that changes it. In a build without HARQ,
``HARQ_STATUS`` reads 0 and a ``HARQ_CLEAR`` write has no effect and gets
OKAY.

11. Conflicts and ordering
==========================

The table gives the outcome wherever two requests can meet on one resource.

.. list-table:: Conflicts
   :header-rows: 1

   * - Meeting requests
     - Outcome
   * - code table write and a job using the entry
     - the write gets SLVERR (section 5.2)
   * - code table write and descriptor validation in the same cycle
     - the validation goes first
   * - doorbell write and a fetch of the same ring
     - the fetch uses the tail value before the write, so the new descriptor is fetched later
   * - ``RING_TAIL`` written back to ``RING_HEAD`` while the head descriptor is read
     - the read completes on the bus and its data is dropped, ``RING_HEAD`` stays, and the
       descriptor is read again once the tail is moved past it (section 8.1)
   * - descriptor read data accepted at the edge at which the rings halt
     - the data is dropped, ``RING_HEAD`` stays, and the descriptor is read again after the
       clear (section 8.1)
   * - two descriptors for one live slot
     - the second waits at its ring head until the first completes
   * - two frames for one slot
     - the first frame goes to the waiting job, the second waits for the next job of that slot
   * - OFFSET write during a decode
     - takes effect from the next dispatched job
   * - ``ET_SET`` write during a decode that uses the set
     - takes effect from the next dispatched job
   * - completion ring HEAD write and a record write
     - the record write uses the head value before the write, up to the edge
       that section 10 gives
   * - IRQ_STATUS write-one-to-clear and a new event of the same cause in one cycle
     - the cause stays set
   * - counter write and an increment in one cycle
     - the counter reads 0 afterwards
   * - a context comes free while a ready job waits and a frame starts
     - section 8.4: a reserving urgent job first, then the ready job unless the frame's class is higher
   * - two jobs become ready in one cycle
     - the lower slot is served first within their class
   * - ``HARQ_CLEAR`` of a process whose slot holds a job
     - SLVERR, no effect
   * - several jobs complete at one edge (section 8.5)
     - their records are queued in this order: the job answered at the stream head, the job of context 0, of context 1, the encode job, then the other jobs by increasing slot
   * - decode output and encode output ready together
     - the order of section 8.9
   * - AXI error responses on a descriptor read and on a record write in one cycle
     - one halt, and ``FATAL_INFO`` holds the record write
