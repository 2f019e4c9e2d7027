=======================================================
Reuss-FHC RU Decompressor and Uplink Combiner Interface
=======================================================

1 Overview
==========

The RU block sits on the radio-unit side of the fronthaul. It holds two
independent paths that share the register unit and the reset.

The downlink decompressor takes the packets of the compression engine and
expands every PRB record exactly as the engine's inline decompressor does,
so each output sample equals the engine's inline result bit for bit. Its
output uses the beat format of the engine's sample port.

The uplink combiner takes the uplink samples of up to four sources of one
cell (the RU's own receiver and cascaded RUs, already in sample form),
pairs each section across the sources by a descriptor, adds the sources PRB
by PRB, scales, rounds and saturates, and sends the combined section in the
beat format of the engine's sample port, so that it can feed an engine that
compresses the uplink.

The block is a top of its own (``fhc_ru_top``, file list ``rtl/fhc_ru.f``)
and needs none of the other blocks. It is built from the units below.

==========================  ==================================================
Unit                        Function
==========================  ==================================================
``fhc_ru_unpack``           Byte window, cuts of section header and records,
                            packet checks, sequence numbers, zero fill,
                            output credits
``fhc_ru_expand``           Field select and expansion of every method
``fhc_ru_dl_out``           Output FIFO, TUSER, TLAST and credit return
``fhc_ru_ul_port``          One a source: input register, FIFO on register
                            files and a prefetched head
``fhc_ru_ul_align``         Descriptor queue and checks, pairing of source
                            sections, the window, absence, beat issue
``fhc_ru_ul_sum``           Sum of the sources, shift, rounding, saturation,
                            output FIFO, TUSER, TLAST
``fhc_ru_regs``             APB4 registers, counters and interrupt
==========================  ==================================================

The block runs on one clock, ``clk``, at 368.64 MHz. Its one reset,
``rst_n``, is asserted asynchronously and released synchronously by the
integrator, and is also the ARESETn of every AXI4-Stream port. A reset of
the block alone, while a master or slave on its ports keeps running, must be
asserted synchronously to ``clk`` as well.

2 Ports
=======

2.1 Clock, reset and interrupt
------------------------------

The global signals are listed below.

=========  =====  =====  ====================================================
Signal     Dir    Width  Description
=========  =====  =====  ====================================================
clk        in     1      Clock, 368.64 MHz nominal
rst_n      in     1      Active-low reset, asynchronous assert
irq        out    1      Level interrupt, OR of the enabled sticky bits
=========  =====  =====  ====================================================

2.2 Packets
-----------

The packet port takes the engine's egress stream. Its signals are listed
below.

===================  =====  =====  ===========================================
Signal               Dir    Width  Description
===================  =====  =====  ===========================================
s_axis_pkt_tvalid    in     1      Beat valid
s_axis_pkt_tready    out    1      Beat accepted when high with TVALID
s_axis_pkt_tdata     in     256    Packet bytes, byte 0 in bits 7:0
s_axis_pkt_tkeep     in     32     Valid bytes, contiguous from byte 0
s_axis_pkt_tlast     in     1      Last beat of a packet
===================  =====  =====  ===========================================

A packet starts at byte 0 of a beat. The kept bytes of every beat of a
packet are taken in order, whatever the beat's fill, so a partial beat
inside a packet needs no special handling. A beat with TKEEP all zero is
contiguous and holds no bytes. A beat whose TKEEP is not contiguous from
byte 0 is a packet error (Section 3.5).

2.3 Downlink samples
--------------------

The downlink output carries one PRB in two beats, as the engine's sample
port does: beat A holds resource elements 0 to 5 and beat B resource
elements 6 to 11. Its signals are listed below.

===================  =====  =====  ===========================================
Signal               Dir    Width  Description
===================  =====  =====  ===========================================
m_axis_dl_tvalid     out    1      Beat valid
m_axis_dl_tready     in     1      Beat taken when high with TVALID
m_axis_dl_tdata      out    192    Six resource elements
m_axis_dl_tuser      out    25     Sideband, fields below
m_axis_dl_tlast      out    1      Last beat of a section
===================  =====  =====  ===========================================

Bits 16j+15 to 16j of TDATA hold component j (0 to 11) of the beat as a
signed value. Even j are in-phase and odd j quadrature components, and
within the PRB the component index i is j for beat A and 12 + j for beat B.
The TUSER fields are listed below.

=======  ========  ==========================================================
Bits     Field     Description
=======  ========  ==========================================================
0        mark      First beat of a section
4:1      stream    Stream number from the section header
13:5     prb       PRB number, start_prb plus the PRB's index in the section
23:14    seq       Sequence number from the section header
24       fill      The PRB is zero filled (Section 3.5)
=======  ========  ==========================================================

Every field except mark is the same on both beats of a PRB. TVALID, once
asserted, stays asserted with TDATA, TUSER and TLAST stable until the beat
is taken.

2.4 Uplink descriptors
----------------------

The descriptor port takes one beat a section. Its signals and fields are
listed below.

=====================  =====  =====  =========================================
Signal                 Dir    Width  Description
=====================  =====  =====  =========================================
s_axis_uldesc_tvalid   in     1      Descriptor valid
s_axis_uldesc_tready   out    1      Descriptor accepted when high with TVALID
s_axis_uldesc_tdata    in     64     Descriptor, fields below
=====================  =====  =====  =========================================

=======  ===========  =====================================================
Bits     Field        Description
=======  ===========  =====================================================
15:0     section_id   Section ID, matched against the sources' marked beats
19:16    tag          Output tag, sent in the output TUSER
28:20    start_prb    First PRB number of the section
37:29    prb_count    Number of PRBs in the section
41:38    mask         Sources that take part, one bit a source
43:42    shift        Output shift S, 0 to 2
63:44    reserved     Ignored
=======  ===========  =====================================================

2.5 Uplink sources
------------------

Each source has its own AXI4-Stream slave, one lane of each port signal
below. Source s uses bit s of the 1-bit signals, bits 192s+191 to 192s of
TDATA and bits 17s+16 to 17s of TUSER. N is the configured source count
(Section 8).

=====================  =====  ======  ========================================
Signal                 Dir    Width   Description
=====================  =====  ======  ========================================
s_axis_src_tvalid      in     N       Beat valid
s_axis_src_tready      out    N       Beat accepted when high with TVALID
s_axis_src_tdata       in     192 N   Six resource elements a beat, as in 2.3
s_axis_src_tuser       in     17 N    Bit 0 first-beat mark, bits 16:1 the
                                      section ID on the marked beat
s_axis_src_tlast       in     1 N     Last beat of the section
=====================  =====  ======  ========================================

The section ID bits are read only on a marked beat. A source section is two
beats a PRB, beat A first, and begins with a marked beat.

2.6 Uplink samples
------------------

The uplink output carries the combined sections in the beat format of the
engine's sample port. Its signals and TUSER fields are listed below.

===================  =====  =====  ===========================================
Signal               Dir    Width  Description
===================  =====  =====  ===========================================
m_axis_ul_tvalid     out    1      Beat valid
m_axis_ul_tready     in     1      Beat taken when high with TVALID
m_axis_ul_tdata      out    192    Six resource elements, as in 2.3
m_axis_ul_tuser      out    22     Sideband, fields below
m_axis_ul_tlast      out    1      Last beat of a section
===================  =====  =====  ===========================================

=======  ===========  =====================================================
Bits     Field        Description
=======  ===========  =====================================================
0        mark         First beat of a section
4:1      tag          The descriptor's output tag
20:5     section_id   The descriptor's section ID
21       fill         No source contributes to the beat (Section 4.4)
=======  ===========  =====================================================

Bits 4:0 match the engine's sample-port TUSER, so the output can drive that
port directly, with the engine's descriptors carrying the same tags.

2.7 APB4
--------

The APB4 slave has 32-bit data and a 12-bit byte address, and runs on
``clk``. Its signals are listed below.

===============  =====  =====  =============================================
Signal           Dir    Width  Description
===============  =====  =====  =============================================
apb_psel         in     1      Select
apb_penable      in     1      Access phase
apb_pwrite       in     1      Write when high
apb_paddr        in     12     Byte address, bits 1:0 ignored
apb_pwdata       in     32     Write data
apb_pstrb        in     4      Byte strobes for writes
apb_pprot        in     3      Accepted and ignored
apb_prdata       out    32     Read data
apb_pready       out    1      Access complete
apb_pslverr      out    1      Error on unmapped addresses
===============  =====  =====  =============================================

Writes, and reads below 0x100, complete with zero wait states. Reads at
0x100 and above complete with one, whether the address is mapped or not. A master must wait for
PREADY in every case. A write updates only the bytes whose PSTRB bit is
set. An access to an unmapped address completes with PSLVERR set, returns
zero on a read and changes nothing. A write to a read-only register is
ignored without an error.

3 Downlink
==========

3.1 Packets
-----------

The packets are those of the engine, as defined in the Reuss-FHC Interface
Specification, Section 4 (Wire format). A packet is a 6-byte section header
followed by prb_count PRB records. The header's fields (stream, start_prb,
prb_count, seq and step) are described in its Section 4.1. A record is a
header byte, method code in bits 7:4 and parameter in bits 3:0, followed by
24 fields of W bits packed most significant bit first from bit 7 of the
first payload byte (its Section 4.2), so a record is 1 + 3W bytes. The
width W of each method is given below.

======  ===========  ===========  ==========  =============================
Method  Candidate    Parameter    W           Valid parameter
======  ===========  ===========  ==========  =============================
0       Passthrough  0            16          0 only
1       BFP 8        exponent e   8           0 to 9
2       BFP 9        exponent e   9           0 to 9
3       BFP 12       exponent e   12          0 to 9
4       BFP 14       exponent e   14          0 to 9
5       Mu-law 8     shift s      8           0 to 15
6       Mu-law 10    shift s      10          0 to 15
7       Modulation   k            k           1 to 5, with step not 0
======  ===========  ===========  ==========  =============================

Method codes 8 to 15 are not defined. A record whose header byte is not
valid by this table is an undefined record (Section 3.5).

3.2 Expansion
-------------

Every field is expanded by its method as in the Reuss-FHC Interface
Specification, Sections 3.2 to 3.5:

* BFP: x' = m * 2^e with m the signed W-bit field, saturated to
  [-32768, 32767].
* Mu-law: the code's magnitude is decoded, rounded back by the shift with
  ties away from zero, and given the code's sign.
* Modulation: x' = (2 * index + 1 - 2^k) * h, with h the step of the
  section header, saturated to [-32768, 32767]. The engine never sends a
  record that saturates, so a saturated modulation record is counted
  (DL_SATURATED).
* Passthrough: x' is the field.

A zero-filled PRB has 24 zero components.

3.3 Output
----------

Every record of a valid section produces one output PRB of two beats, in
packet order. A valid section always produces exactly prb_count PRBs, with
zero-filled PRBs where its packet is short or broken (Section 3.5). The
first beat of a section has the mark, and the last beat has TLAST. A packet
whose section header is not valid produces no output.

The sequence number of each stream is checked. After a reset the first
valid section header of a stream sets the stream's expected number to its
seq plus one, modulo 1024, without a count. A later valid header whose seq
differs from the expected number is counted as a gap (DL_SEQ_GAP), its data
is sent as normal, and the expected number becomes its seq plus one. A
header that is not valid changes no expected number.

3.4 Throughput and latency
--------------------------

With m_axis_dl_tready high and the packet port offered a beat every cycle,
the downlink sends one beat every cycle, which is one PRB every two cycles,
for every mix of methods and parameters and every section length from 1 to
273 PRBs. This includes eight 4-byte records in one beat and a section
header in every packet. The packet port lowers TREADY when the byte window
is full. The window takes the next beat while it holds at most 96 bytes
that are not yet cut, and the port's input buffer holds two beats in front
of it, so with the output stalled the port takes beats until more than 96
bytes wait in the window and two more beats wait in the buffer.

The first output beat of a record is on the output, TVALID high, no later
than 24 cycles after the later of two events: the cycle in which the input
beat that completes the record is accepted, and the cycle in which the last
beat of the previous output PRB is taken. The bound holds with
m_axis_dl_tready high, and applies to zero-filled PRBs from the cycle in
which the event that causes the fill is accepted. Records that arrive
together, up to eight in one beat, therefore leave one every two cycles.

3.5 Packet errors
-----------------

The packet errors and their outcomes are listed below. At most one of them
is counted for a packet, the first in byte order. A sequence gap (Section
3.3) is counted apart from them, so a packet can count a gap and one
packet error. Discarded bytes are never
expanded.

======================  =====================================================
Case                    Outcome
======================  =====================================================
Header not valid        prb_count is 0, or start_prb + prb_count is over
                        273. The packet is discarded through TLAST. Counted
                        in DL_BAD_HEADER. A packet that ends before its six
                        header bytes are complete, including a packet of no
                        bytes, is counted the same way
Record not defined      The record's header byte is not valid (Section
                        3.1). That PRB and every later PRB of the section
                        are zero filled, and the packet's remaining bytes
                        are discarded through TLAST. Counted in
                        DL_BAD_RECORD
Packet short            TLAST comes before the last record is complete. The
                        partial record is dropped and the rest of the
                        section is zero filled. Counted in DL_SHORT
Packet long             Kept bytes follow the last record of the section.
                        They are discarded through TLAST. Counted in
                        DL_LONG
TKEEP not contiguous    The beat's bytes are not taken, and the packet ends
                        before the beat. The section is completed as for a
                        short packet if it is not complete, and the beat and
                        the rest of the packet through TLAST are discarded.
                        Counted in DL_TKEEP only. Before the section header
                        is complete the packet is discarded and counted in
                        DL_TKEEP only
======================  =====================================================

A record whose header byte is the last byte of the packet and is not
defined counts as an undefined record. A beat with TKEEP not contiguous
that follows a complete section counts in DL_TKEEP, and one that follows
bytes after the last record counts only as a long packet.

A zero-filled PRB carries the fill flag on both beats, takes its two output
cycles, and is counted in DL_FILL rather than in a method counter. While
the section is filled, the byte window goes on taking the beats of the next
packet up to its capacity.

3.6 Enable
----------

CTRL.DL_ENABLE stops the packet port at a packet boundary. When it is
cleared, a packet in progress completes, including its discard up to
TLAST, and s_axis_pkt_tready is then low before the first beat of the next
packet until the bit is set again. Output PRBs already cut are sent. A
write applies to every packet boundary from the second cycle after its
access phase. At a boundary in the cycle right after the access phase the
old or the new value applies, the order is free.

4 Uplink
========

4.1 Descriptors
---------------

Descriptors wait in a queue of the configured depth (8 at the shipped
size, read in CONFIG.DESC_DEPTH), which includes the active one. The
descriptor at the head of the queue is the active section, and becomes
active in the cycle after the previous section's last beat is issued. A descriptor is not valid when any of the cases
below holds:

* mask is 0, or has a bit set at or above the configured source count;
* prb_count is 0, or start_prb + prb_count is over 273;
* shift is above 2.

A descriptor that is not valid is dropped when it reaches the head of the
queue, takes no source beats and produces no output, and is counted in
UL_INVALID. s_axis_uldesc_tready is high while the queue has room and
CTRL.UL_ENABLE is set.

Every valid descriptor produces its section at exactly 2 * prb_count
output beats, in descriptor order, with the mark on its first beat, TLAST
on its last beat and its tag and section ID in TUSER on every beat. The
output tags therefore stay consecutive for an engine downstream.

4.2 Source ports
----------------

Each source port holds up to C beats, where C is the configured FIFO depth
(128 at the shipped size, read in CONFIG.FIFO_DEPTH). Every beat that the
port has accepted and the combiner has not yet popped or discarded at its
head counts, wherever it waits in the port. s_axis_src_tready of a source
is high exactly while its port holds fewer than C beats, so a port from
which nothing is popped takes exactly C beats. A beat accepted into an
empty port is at the head, where the combiner can act on it, no later than
the fourth cycle after its acceptance.

The leading source's port also holds the beats that arrive while the
lagging source's matching beat reaches its head. With every source
offering a beat every cycle and m_axis_ul_tready high, a source may
therefore lead another by up to C - 5 beats (123 beats, 334 ns, at the
shipped size) without backpressure, and beyond that is held back by
TREADY alone.

Each source is handled at its FIFO head by the rules below, which apply to
the active section and the sources of its mask. A source outside the mask,
and every source while no section is active, keeps its beats at its head
untouched, except for a stale or long discard that is already under way.
Such a discard goes on whatever the mask, and ends after the discarded
beat with TLAST or at a marked beat, which stays at the head.

4.3 Pairing
-----------

A masked source first waits for the section's marked beat. At its head:

* An unmarked beat is discarded and counted in UL_UNMARKED of the source.
* A marked beat is compared with the active section by
  d = (beat section ID - descriptor section ID) modulo 65536, as below.

==============  ============================================================
d               Outcome
==============  ============================================================
0               Paired. The beat is the section's first beat from this
                source
1 to 32767      The source lost this section. It is absent for the section,
                its beat stays at its head for a later descriptor, and the
                case is counted in UL_LOST of the source
32768 to 65535  A stale section, whose descriptor was lost or has already
                been completed. The beat and the beats after it are
                discarded through TLAST or up to the next marked beat, which
                is not discarded, and the case is counted once in UL_STALE
                of the source. The source then waits for a mark again
==============  ============================================================

A paired source gives the section's beats in order, one for each output
beat. Its section can end early or run long:

* Short: the source's beat with TLAST comes before the section's last beat,
  or a marked beat reaches its head at any later position of the section,
  the last included. The
  source adds zeros for the rest of the section, and the case is counted
  once in UL_SHORT of the source. A marked beat that ends the section stays
  at the head for a later section.
* Long: the source's beat at the section's last position has no TLAST. The
  beats after it are discarded through TLAST or up to the next marked beat,
  and the case is counted once in UL_LONG of the source. The discard goes
  on after the section is complete.

4.4 Window and absence
----------------------

A masked source that is neither absent nor ended blocks the section while
the beat that the next output beat needs from it (the marked beat, or the
next beat of its section) is not at its head. The window counts the cycles
in which all of the following hold:

* the output has room for a beat (an output beat could be issued);
* some masked source blocks the section;
* some source, masked or not, has a beat at its head.

A common pause of every source therefore never counts, and a section whose
masked sources are all silent times out once the traffic of any source
waits behind it. The count clears when an output beat is issued and when a
section becomes active, and stops at 131071. The window has two expiries,
with W the value of CTRL.WINDOW (a value of 0 acts as 1):

* First expiry. In the counting cycle in which the count reaches W, every
  source that blocks the section and has no beat at all at its head in
  that cycle becomes absent for the rest of the section and is counted in
  UL_LATE of the source. A source that has a beat at its head in that
  cycle, even one that is being discarded, is not made absent then.
* Second expiry. In the counting cycle in which the count reaches
  W + 4 * prb_limit + 2 (W + 1,094 at the shipped prb_limit of 273), every
  source that still blocks the section becomes absent and is counted in
  UL_LATE, whatever is at its head, including a beat that is being
  discarded.

Each expiry is decided again at every later counting cycle while the count
is at or above its threshold. The second expiry leaves room for a source
that is late by less than W to discard two stale sections of the largest
size (4 * prb_limit beats) before its own marked beat, so such a source
still pairs. A source that sends unmarked beats or stale sections without
a pause cannot hold a section beyond the second expiry.

An absent source adds zeros. While the section is active it discards at
its head every unmarked beat, and a marked beat with the section's ID
through TLAST, and stops at any other marked beat, which waits for a later
descriptor. This discard ends when the section is complete. A stale or
long discard that is under way when the source is made absent goes on
through its TLAST or up to the next marked beat, as in Section 4.3. An
unmarked beat that the absent source discards is counted in UL_UNMARKED
of the source when it would have been counted so by a source waiting for
a mark, that is, unless it belongs to a stale or long discard under way,
or to a section of this source that was paired with the active section or
whose marked beat carries the active section's ID (the beats after such a
marked beat up to its TLAST). Once the section is complete, any part of the late section
that arrives later meets the pairing rules of the next section as usual:
a marked beat is stale, and an unmarked beat is counted as unmarked.

A source made absent by the window stays absent, without a wait, for every
later section in whose mask it is and that becomes active while the
source has no beat at its head, whether or not a discard is under way.
Such a section counts the source in UL_LATE again. The persistence ends
in any cycle in which a beat is at the source's head, masked or not and
even if it is then discarded, after which the pairing rules apply as
usual. A source that is dead for many sections therefore costs one window,
not one window a section.

A beat is issued in a cycle when the section is active, the output has
room, and no masked source blocks the section. While a section is active
its next output beat is therefore issued no later than the cycle after the
count reaches the second expiry, whatever any source sends. The count
advances in every cycle in which the output has room and some source has a
beat at its head, so a section waits longer only while the output is
stalled or every source is silent. It pops the head beat of
every masked source that is paired and has not ended (the contributing
sources) and adds them. A beat with no contributing source carries the
fill flag. A section whose first beat has the fill flag has every masked
source absent, is sent as zeros, and is counted in UL_ZERO_SECTIONS.

4.5 Combining arithmetic
------------------------

For each component i of an output beat, with x_s the component of
contributing source s and 0 for every other source:

   v = sum over s of x_s   (exact, -131072 to 131068)

   y = RNE(v / 2^S), saturated to [-32768, 32767]

where S is the descriptor's shift and RNE rounds to the nearest integer
with ties to even. A beat in which any component saturates is counted in
UL_SATURATED. Saturation can occur only at S = 0 and S = 1, because the
largest sums at S = 2 round to -32768 and 32767.

4.6 Throughput, latency and skew
--------------------------------

With m_axis_ul_tready high and four masked sources each offering a beat
every cycle, the combiner sends one beat every cycle, across section
boundaries and for sections of any length from 1 to 273 PRBs. The output
beat that contains the last contributing beat is on the output, TVALID
high, no later than 16 cycles after the cycle in which that source beat
was accepted, with m_axis_ul_tready high. The bound applies to beats whose
issue does not wait for the window, that is while every masked source is
paired or absent.

Sources skewed by up to C - 5 beats (Section 4.2) cause no backpressure
and no absence. A larger skew holds back the leading source by TREADY. A source
that is later than CTRL.WINDOW counting cycles is absent for that section
and counted late, so CTRL.WINDOW (reset value 512 cycles, 1.39 us) must
exceed the largest skew that the integration accepts. A masked source that
sends unmarked beats or stale sections without a pause holds each section
until the second expiry (Section 4.4), W + 1,094 counting cycles at the
shipped size, and is absent for it after that.

4.7 Enable
----------

CTRL.UL_ENABLE stops the descriptor port. Descriptors already queued
complete under the rules above. The source ports go on taking beats while
their FIFOs have room.

5 Cases that meet one section
=============================

The outcome is given below wherever two events can meet on one section,
source or register.

======================================  =====================================
Case                                    Outcome
======================================  =====================================
First expiry in the cycle a late        The source has a beat at its head, so
beat reaches the source's head          it is not made absent. In terms of
                                        the ports, a beat accepted 4 or more
                                        cycles before the expiry cycle is
                                        never made absent, and the outcome of
                                        a beat accepted in the 3 cycles
                                        before it is free
First expiry while a stale section      The stale discard goes on. The
is discarded at a masked source         source is made absent and counted
                                        late only if its head is empty in
                                        the expiry cycle
Second expiry while a stale section     The source is made absent and
or unmarked beats are discarded at a    counted late. The stale discard goes
masked source                           on through its TLAST or up to the
                                        next marked beat
Second expiry in the cycle the          The source does not block in that
source's own marked beat is at its      cycle, so it pairs
head
Second expiry in the cycle a marked     The source is made absent by the
beat of a later section (d from 1 to    expiry and counted in both UL_LOST
32767) reaches the source's head        and UL_LATE. The beat stays at its
                                        head for a later descriptor
A late section that arrives after its   Its marked beat is stale for the
section is complete                     next section (Section 4.4)
Lost source section                     The next section's marked beat gives
                                        d from 1 to 32767, so the source is
                                        absent for the lost section and
                                        counted lost
Lost descriptor                         The source sections of the lost
                                        descriptor give d from 32768 to
                                        65535 for the next descriptor and
                                        are discarded as stale
CTRL.WINDOW written during a count      The new value applies from the next
                                        cycle. A count already at or above
                                        either new threshold expires at the
                                        next counting cycle
CTRL.UL_ENABLE cleared in a section     The section and every queued
                                        descriptor complete
CTRL.DL_ENABLE cleared in a packet      The packet completes (Section 3.6)
A counter increment meets               The clear wins, and the counter reads
CTRL.STATS_CLEAR                        0 afterwards
A sticky bit is set in the cycle of     The bit stays set
a write 1 to clear it
A read in the cycle of an increment     Returns either the old or the new
                                        value, the order is free
Reset in a section or packet            Section 6
======================================  =====================================

6 Reset
=======

While rst_n is low, s_axis_pkt_tready, s_axis_uldesc_tready, every
s_axis_src_tready, m_axis_dl_tvalid and m_axis_ul_tvalid are low. A reset
discards everything in flight and queued: packet bytes, cut records,
output PRBs, descriptors, source beats and output beats. Registers,
counters, the expected sequence numbers and the window's persistence
return to their reset values. An output section being sent is cut off
without TLAST. Because rst_n is the ARESETn of every port, the slaves of
the two outputs are reset with the block. An engine fed by the uplink
output must be reset with the RU block, or its masters must keep the tag
jump of a reset of the RU block alone within the engine's tag rule
(Reuss-FHC Interface Specification, Section 6.2). The first section that
the block sends after such a reset must carry a tag 0 to 7 ahead of the
next descriptor that the engine pairs. With tags that run on across the
reset, this allows at most 7 sections whose uplink descriptor the block had
accepted, or its master dropped at the reset, and whose marked output beat
the engine had not yet accepted.

After rst_n is released, a TREADY output can stay low until the first
rising edge of clk and is high from that edge on (s_axis_pkt_tready only
while CTRL.DL_ENABLE is set, and s_axis_uldesc_tready only while
CTRL.UL_ENABLE is set and the queue has room), and an APB access may start
in the first cycle after the release.
After a reset the packet port treats its first beat as the start of a
packet, and each source port waits for a mark (Section 4.3).

The packet port has no start marker, so it cannot tell the rest of a packet
from a new packet. When the block alone is reset while its packet master
goes on in the middle of a packet, the rest of that packet is read as a
packet under Sections 3.1 to 3.5. Its first six kept bytes are read as a
section header. A header that is not valid discards the bytes through TLAST
and is counted in DL_BAD_HEADER. A header that happens to be valid yields
its section from the bytes that follow, with every packet error that they
meet handled and counted as for any packet. In both cases the port is in
step again from the beat after that TLAST, and every later packet is
expanded as it was sent.

When the packet master alone is reset in the middle of a packet, the packet
that it cut off has no TLAST, and the block reads the bytes of the next
packet as the rest of it. The rules of Section 3.5 apply to the joined
bytes, the section of the next packet is lost, and the port is in step
again from the beat after its TLAST.

7 Registers
===========

7.1 Map
-------

The register map is listed below. Addresses are byte offsets. Every other
address from 0x000 to 0xFFF is unmapped, and so are the per-source
counters of sources at or above the configured source count.

==============  ===================  ======  =================================
Offset          Name                 Access  Description
==============  ===================  ======  =================================
0x000           ID                   RO      0x52554331
0x004           VERSION              RO      0x00010000
0x008           CTRL                 RW      Control
0x00C           STATUS               RO/W1C  Idle and sticky event bits
0x010           IRQ_ENABLE           RW      Interrupt enable per event bit
0x014           CONFIG               RO      Configuration of the build
0x100           DL_SECTIONS          RO      Downlink sections sent
0x104           DL_FILL              RO      Zero-filled PRBs
0x108           DL_BAD_HEADER        RO      Section headers not valid
0x10C           DL_BAD_RECORD        RO      Records not defined
0x110           DL_SHORT             RO      Short packets
0x114           DL_LONG              RO      Long packets
0x118           DL_TKEEP             RO      Beats with TKEEP not contiguous
0x11C           DL_SEQ_GAP           RO      Sequence gaps
0x120           DL_SATURATED         RO      Modulation records saturated
0x140 + 4m      DL_METHOD[m]         RO      Records of method code m, 0 to 7
0x200           UL_SECTIONS          RO      Uplink sections sent
0x204           UL_BEATS             RO      Uplink beats sent
0x208           UL_INVALID           RO      Descriptors not valid
0x20C           UL_ZERO_SECTIONS     RO      Sections sent as zeros
0x210           UL_SATURATED         RO      Beats with a saturated component
0x240 + 32s     UL_LOST[s]           RO      Source s, sections lost
0x244 + 32s     UL_STALE[s]          RO      Source s, stale sections
0x248 + 32s     UL_UNMARKED[s]       RO      Source s, unmarked beats
0x24C + 32s     UL_LATE[s]           RO      Source s, sections late
0x250 + 32s     UL_SHORT[s]          RO      Source s, short sections
0x254 + 32s     UL_LONG[s]           RO      Source s, long sections
==============  ===================  ======  =================================

7.2 Fields
----------

The fields of the control and status registers are listed below. Bits not
listed read as zero and ignore writes. The reset values of CTRL and CONFIG
are those of the shipped configuration, and Section 8 gives them for the
other configurations.

===========  =====  ================  =====  ==================================
Register     Bits   Field             Reset  Description
===========  =====  ================  =====  ==================================
CTRL         0      DL_ENABLE         1      Packet port runs (Section 3.6)
CTRL         1      UL_ENABLE         1      Descriptor port runs (Section
                                             4.7)
CTRL         2      STATS_CLEAR       0      Write 1 to clear every counter;
                                             reads 0
CTRL         31:16  WINDOW            512    Window in counting cycles
STATUS       0      DL_IDLE           1      Downlink has nothing in flight
STATUS       1      UL_IDLE           1      Uplink has nothing in flight
STATUS       8      BAD_HEADER        0      Sticky, write 1 to clear
STATUS       9      BAD_RECORD        0      Sticky, write 1 to clear
STATUS       10     DL_SHORT          0      Sticky, write 1 to clear
STATUS       11     DL_LONG           0      Sticky, write 1 to clear
STATUS       12     TKEEP             0      Sticky, write 1 to clear
STATUS       13     SEQ_GAP           0      Sticky, write 1 to clear
STATUS       14     DL_SATURATED      0      Sticky, write 1 to clear
STATUS       16     UL_INVALID        0      Sticky, write 1 to clear
STATUS       17     LOST              0      Sticky, any source
STATUS       18     STALE             0      Sticky, any source
STATUS       19     UNMARKED          0      Sticky, any source
STATUS       20     LATE              0      Sticky, any source
STATUS       21     UL_SHORT          0      Sticky, any source
STATUS       22     UL_LONG           0      Sticky, any source
STATUS       23     ZERO_SECTION      0      Sticky, write 1 to clear
STATUS       24     UL_SATURATED      0      Sticky, write 1 to clear
IRQ_ENABLE   24:8   ENABLE            0      Enables of STATUS bits 24:8.
                                             Bit 15 is stored and has no
                                             effect
CONFIG       3:0    SOURCES           4      Configured source count N
CONFIG       15:4   FIFO_DEPTH        128    Beats a source port holds, C
                                             (Section 4.2)
CONFIG       23:16  DESC_DEPTH        8      Descriptor queue depth
===========  =====  ================  =====  ==================================

The irq output is high while any STATUS bit from 8 to 24 and its
IRQ_ENABLE bit are both set, one cycle behind them, so it also falls one
cycle after a clear or an enable write. Every sticky bit is set in the
cycle in which its counter increments (any source for the per-source
bits). An idle bit rises two cycles after its path goes idle and falls one
cycle after the path goes busy. The rise waits the extra cycle so that the
last events of the path reach their counters and sticky bits first
(Section 7.3).

DL_IDLE is 1 when no packet is open (a packet whose TLAST has not been
taken, including a discard), the byte window is empty, and no cut record,
expanded PRB or output beat is in flight. UL_IDLE is 1 when no descriptor
is queued, every source port is empty, no discard is under way, and no
issued or output beat is in flight. DL_IDLE reads 0 from no
later than the third cycle after the first beat of a packet is accepted.
The wait for a first
packet or a first mark after a reset does not count as busy. Software can
clear both enables, wait for both idle bits and then reset the block
without losing an accepted section.

7.3 Counters
------------

The counters are counter_w bits wide (32 at the shipped size, Section 8)
and wrap. Each counts the events below. The counter and sticky bit of an event have their final value once STATUS
reads the path idle, and with nothing queued ahead of the event and the
outputs ready, no later than 64 cycles after the port transfer that
completes it. UL_LATE and UL_INVALID have no such bound, because their
events happen inside the block.

=================  ==========================================================
Counter            Event
=================  ==========================================================
DL_SECTIONS        A downlink output beat with TLAST is taken
DL_METHOD[m]       A record of method code m is expanded
DL_FILL            A zero-filled PRB is produced
DL_BAD_HEADER      A packet is discarded for its header (Section 3.5)
DL_BAD_RECORD      A record is not defined
DL_SHORT           A packet ends before its last record is complete
DL_LONG            A packet has bytes after its last record
DL_TKEEP           A beat with TKEEP not contiguous ends a packet
DL_SEQ_GAP         A valid header's seq differs from the expected number
DL_SATURATED       A modulation record has a saturated component
UL_SECTIONS        An uplink output beat with TLAST is taken
UL_BEATS           An uplink output beat is taken
UL_INVALID         A descriptor that is not valid is dropped
UL_ZERO_SECTIONS   A section is sent as zeros
UL_SATURATED       An output beat with a saturated component is produced
UL_LOST[s]         Source s lost a section (Section 4.3)
UL_STALE[s]        Source s starts the discard of a stale section
UL_UNMARKED[s]     Source s discards an unmarked beat while it waits for a
                   mark, or while it is absent (Section 4.4)
UL_LATE[s]         Source s is made absent by the window or stays absent
                   by persistence
UL_SHORT[s]        Source s ends a section early
UL_LONG[s]         Source s runs past a section's last beat
=================  ==========================================================

Writing 1 to CTRL.STATS_CLEAR sets every counter to zero. Sticky status
bits and the expected sequence numbers are not affected.

8 Configuration
===============

The block takes one configuration struct, ``fhc_ru_cfg_t``, whose fields
are listed below. Elaboration stops on a value outside its range.

===============  =========  ===================================================
Field            Shipped    Range and use
===============  =========  ===================================================
sources          4          2 to 4. Sets the width of the source ports
src_fifo_depth   128        Beats a source port holds, C (Section 4.2). Power
                            of two, 8 to 128. Only 64 and 128 build with
                            register-file macros (64 or 128 words of 64
                            bits), the other depths with behavioural RAMs
desc_depth       8          Descriptor queue depth, 2 to 15
prb_limit        273        Largest start_prb + prb_count on both paths.
                            Sections 3.5 and 4.1 fix it at 273
counter_w        32         Counter width, 2 to 32. Only tests change it
dl_enable_reset  1          Reset value of CTRL.DL_ENABLE
ul_enable_reset  1          Reset value of CTRL.UL_ENABLE
window_reset     512        Reset value of CTRL.WINDOW, 1 to 65535
===============  =========  ===================================================

The package holds the shipped configuration and two test sizes, which are
listed below with the reset values of CTRL and CONFIG that follow from
them. The small size makes the FIFOs and counters short. The medium size
takes the values that the other two leave out: an odd source count,
64-word register files, a queue depth that is not a power of two, a
16-bit counter and both enables cleared at reset. It is built through its
own top, ``fhc_ru_medium``, which has the ports of ``fhc_ru_top``.

===============  ====================  ==================  ===================
Field            FHC_RU_CFG_DEFAULT    FHC_RU_CFG_SMALL    FHC_RU_CFG_MEDIUM
===============  ====================  ==================  ===================
sources          4                     2                   3
src_fifo_depth   128                   16                  64
desc_depth       8                     4                   6
prb_limit        273                   273                 273
counter_w        32                    4                   16
dl_enable_reset  1                     1                   0
ul_enable_reset  1                     1                   0
window_reset     512                   64                  300
CTRL reset       0x02000003            0x00400003          0x012C0000
CONFIG reset     0x00080804            0x00040102          0x00060403
===============  ====================  ==================  ===================
