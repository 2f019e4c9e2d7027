==========================================
Reuss-FHC Interface Specification
==========================================

1 Overview
==========

Reuss-FHC is a 16-stream fronthaul compression engine. It takes IQ samples
on a 192-bit AXI4-Stream port, one section descriptor per section on a
second AXI4-Stream port, and sends one packet per section on a 256-bit
AXI4-Stream egress. Each physical resource block (PRB) of 12 resource
elements (24 signed 16-bit components) is compressed by every candidate
method in parallel, each candidate is expanded again exactly as the far end
would expand it, and the smallest candidate that meets the stream's error
budget is sent. Configuration and statistics are reached over APB4.

The block has one clock, ``clk``, and one reset, ``rst_n``. The reset is
asserted asynchronously and must be released synchronously to ``clk`` by
the integrator. It is the ARESETn of all four interfaces. A reset of the
block alone, while a master or slave on its ports keeps running, must be
asserted synchronously to ``clk`` as well. The engine accepts one PRB every
two cycles, which is one sample beat every cycle.

2 Ports
=======

2.1 Clock, reset and interrupt
------------------------------

The table below lists the global signals.

=========  =====  =====  ====================================================
Signal     Dir    Width  Description
=========  =====  =====  ====================================================
clk        in     1      Clock, 368.64 MHz nominal
rst_n      in     1      Active-low reset, asynchronous assert
irq        out    1      Level interrupt, OR of enabled sticky error bits
=========  =====  =====  ====================================================

2.2 Sample ingress
------------------

The sample port carries sections back to back in descriptor order. Each PRB
takes two beats: beat A holds resource elements 0 to 5, beat B holds
resource elements 6 to 11. The table below lists its signals.

==================  =====  =====  ===========================================
Signal              Dir    Width  Description
==================  =====  =====  ===========================================
s_axis_iq_tvalid    in     1      Beat valid
s_axis_iq_tready    out    1      Beat accepted when high with TVALID
s_axis_iq_tdata     in     192    Six resource elements, see below
s_axis_iq_tuser     in     5      Bit 0 first-beat mark, bits 4:1 section tag
s_axis_iq_tlast     in     1      Last beat of the section
==================  =====  =====  ===========================================

Component j of a beat (j from 0 to 11) is ``tdata[16j+15:16j]``, a signed
two's complement value. Even j are in-phase and odd j are quadrature
components, so beat A carries RE 0 I, RE 0 Q, RE 1 I and so on up to RE 5 Q,
and within the PRB component index i is j for beat A and 12 + j for beat B.

TUSER bit 0 is set on the first beat of every section and on no other beat.
TUSER bits 4:1 carry the section tag on that first beat and are ignored on
the others. The tag is the same 4-bit value as the descriptor's tag field
and lets the ingress pair each section with its own descriptor (Section
6.2). TLAST is set on the last beat of every section.

2.3 Section descriptors
-----------------------

One descriptor is sent for each section, in the same order as the sections.
Descriptors may arrive ahead of their sections. The ingress holds up to 7
descriptors that are not yet paired or dropped, 5 in the descriptor queue
and 2 in the input buffer, and s_axis_desc_tready is low while all 7 are
held.

====================  =====  =====  ==========================================
Signal                Dir    Width  Description
====================  =====  =====  ==========================================
s_axis_desc_tvalid    in     1      Descriptor valid
s_axis_desc_tready    out    1      Descriptor accepted when high with TVALID
s_axis_desc_tdata     in     96     Descriptor, fields below
====================  =====  =====  ==========================================

The descriptor fields are listed below. Reserved bits are ignored.

=========  ===========  =================================================
Bits       Field        Description
=========  ===========  =================================================
3:0        stream       Stream number, 0 to 15
12:4       start_prb    First PRB number of the section
21:13      prb_count    Number of PRBs in the section
28:22      mask         Allowed compressed candidates, one bit each
31:29      qam_bits     Bits per component k for modulation compression
47:32      step         Constellation step h, unsigned
51:48      tag          Section tag, matched against TUSER bits 4:1
63:52      reserved
80:64      recip        Reciprocal of the step, unsigned, 16 fraction bits
95:81      reserved
=========  ===========  =================================================

The mask bits are, from bit 0: modulation compression, BFP 8, mu-law 8,
BFP 9, mu-law 10, BFP 12, BFP 14. Passthrough is always allowed.

The reciprocal is an unsigned 17-bit number with 16 fraction bits, so its
value is recip / 65536 and step 1 is represented by 65536. Software should
write round(65536 / h). The engine uses the value as given. Every index it
derives is confirmed by multiplying back by the step, so a wrong reciprocal
can only disqualify the modulation candidate and never corrupts data.

A descriptor is invalid when its prb_count is 0, when start_prb + prb_count
is over 273, or when mask bit 0 is set and either qam_bits is outside 1 to
5 or step is 0.

2.4 Egress
----------

=======================  =====  =====  =======================================
Signal                   Dir    Width  Description
=======================  =====  =====  =======================================
m_axis_egress_tvalid     out    1      Beat valid
m_axis_egress_tready     in     1      Beat taken when high with TVALID
m_axis_egress_tdata      out    256    Packet bytes, byte 0 in bits 7:0
m_axis_egress_tkeep      out    32     Valid bytes, contiguous from byte 0
m_axis_egress_tlast      out    1      Last beat of a packet
=======================  =====  =====  =======================================

Byte b of a beat is ``tdata[8b+7:8b]`` and is sent before byte b + 1. TKEEP
is all ones on a full beat. A beat is partial only when it ends a packet
(TLAST set) or when the packer flushes on its timeout (Section 5.3). The
bytes of a partial beat are contiguous from byte 0. TVALID, once asserted,
stays asserted with TDATA, TKEEP and TLAST stable until the beat is taken.

2.5 APB4
--------

The APB4 slave has 32-bit data and a 12-bit byte address, and runs on
``clk``.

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

Writes complete with zero wait states. Reads below 0x100 complete with zero
wait states and reads of the statistics counters (0x100 and above) with one.
Reads of unmapped addresses complete with zero wait states. A master must
wait for PREADY in every case. A write updates only the bytes whose PSTRB
bit is set. An access to an unmapped address completes with PSLVERR set,
returns zero on a read and changes nothing. A write to a read-only register
is ignored without an error.

3 Candidates and encoding rules
===============================

Every PRB is encoded by all seven compressed candidates and by passthrough.
In the rules below x is a component (a signed 16-bit integer), and RNE(v)
rounds the rational number v to the nearest integer with ties to even.

3.1 Candidate table
-------------------

The candidates in the selector's order of preference are listed below, with
the method code and parameter of the PRB header byte.

=====  ========================  ======  ==========  ====  =========
Order  Candidate                 Method  Parameter   Bits  PRB bytes
=====  ========================  ======  ==========  ====  =========
1      Modulation compression    7       k           k     1 + 3k
2      BFP 8                     1       exponent    8     25
3      Mu-law 8                  5       shift       8     25
4      BFP 9                     2       exponent    9     28
5      Mu-law 10                 6       shift       10    31
6      BFP 12                    3       exponent    12    37
7      BFP 14                    4       exponent    14    43
8      Passthrough               0       0           16    49
=====  ========================  ======  ==========  ====  =========

3.2 Block floating point
------------------------

For mantissa width W (8, 9, 12 or 14) the exponent e is the smallest
integer e >= 0 at which RNE(x / 2^e) lies in [-2^(W-1), 2^(W-1) - 1] for all
24 components. It never exceeds 9. The mantissa of each component is
m = RNE(x / 2^e), sent as a W-bit two's complement field. The expansion is
x' = m * 2^e, saturated to [-32768, 32767] (m = 64 with e = 9 gives 32767).

3.3 Mu-law
----------

The shift is s = 15 - n, where n is the bit length of the largest
one's-complement magnitude in the PRB. The one's-complement magnitude of x
is x for x >= 0 and -x - 1 for x < 0, and the bit length of 0 is 0, so an
all-zero PRB has s = 15. Each component is shifted, y = x * 2^s, which always
lies in [-32768, 32767].

The code has a sign bit, a 3-bit segment g and an M-bit mantissa f, with
M = 4 for the 8-bit code and M = 6 for the 10-bit code. The field order,
from the MSB, is sign, segment, mantissa. The base step is q = 2^(8 - M).
The magnitude a code stands for is

* g = 0: v = f * q
* g = 1 to 7: v = (2^M + f) * q * 2^(g-1)

so segment 0 and segment 1 share the step q and each higher segment doubles
it. Encoding takes a = abs(y) (0 to 32768) and the sign bit, which is 1 for
every y < 0, including values whose magnitude rounds to zero:

1. If a < 2^M * q (that is 256), g = 0 and f = RNE(a / q). A result of 2^M
   carries into g = 1, f = 0.
2. Otherwise g is the segment with 2^(7+g) <= a < 2^(8+g) and
   f = RNE(a / (q * 2^(g-1))) - 2^M. A result of 2^M carries into g + 1,
   f = 0.
3. A carry out of g = 7, and a = 32768, saturate to g = 7, f = 2^M - 1.

The largest code magnitude is 31744 for the 8-bit code and 32512 for the
10-bit code. Expansion decodes v from the code, rounds it back by the shift
with ties away from zero, r = floor((v + 2^s / 2) / 2^s) for s >= 1 and
r = v for s = 0, and applies the sign: x' = -r when the sign bit is set,
otherwise x' = r.

3.4 Modulation compression
--------------------------

The candidate is evaluated only when mask bit 0 is set; otherwise it fails.
With k = qam_bits, h = step and r = recip, each component gives

    o = floor((x * r + 2^15) / 2^16)

which is an arithmetic shift of the 34-bit signed product after adding
one half. The component is accepted when o is odd, abs(o) <= 2^k - 1 and
o * h = x exactly. Its field is the k-bit index (o + 2^k - 1) / 2. The
candidate fails for the PRB if any of its 24 components is not accepted.
Expansion is x' = (2 * index + 1 - 2^k) * h. An all-zero PRB never passes,
since 0 is even.

3.5 Passthrough
---------------

Each component is sent as its 16-bit value. Expansion is the identity.

3.6 Error budget
----------------

For each BFP and mu-law candidate the error energy is E = sum of
(x - x')^2 and the signal energy is S = sum of x^2, both over the 24
components and both exact integers. With B the stream's budget (0 to 31)
the candidate passes when E * 2^B <= S. An all-zero PRB therefore passes
only candidates with zero error. Modulation compression passes when every
component was accepted by the compressor and expands to exactly x.

3.7 Selection
-------------

The PRB is sent with the first candidate in the order of Section 3.1 that is
allowed by the mask and passes. When none does, it is sent as passthrough.
The PRB counts in exactly one statistics category of its stream:

============  ============================================================
Category      Condition
============  ============================================================
Modulation    Modulation compression chosen
BFP           Any BFP width chosen
Mu-law        Either mu-law code chosen
Passthrough   Passthrough chosen and the mask is zero
Fallback      Passthrough chosen and the mask is not zero
============  ============================================================

4 Wire format
=============

4.1 Packet
----------

Each valid section produces one packet: a 6-byte section header followed by
prb_count PRB records, in PRB order, with no gaps. The last beat of the
packet has TLAST set. The section header is the 48-bit value below, sent most
significant byte first.

=======  ===========  ================================================
Bits     Field        Description
=======  ===========  ================================================
47:44    stream       Stream number
43:35    start_prb    From the descriptor
34:26    prb_count    From the descriptor
25:16    seq          Section sequence number of the stream
15:0     step         From the descriptor
=======  ===========  ================================================

The sequence number of each stream starts at 0 after reset and increases by
one, modulo 1024, for every valid section of that stream. Packets leave in
the order in which their sections started, across all streams.

4.2 PRB record
--------------

A record is a header byte followed by the payload. The header byte holds the
method code in bits 7:4 and the parameter in bits 3:0 (Section 3.1). The
payload is the 24 fields in component order, each W bits wide, packed most
significant bit first with no gaps, starting at bit 7 of the first payload
byte. Since 24 W-bit fields make 3W bytes, the record is 1 + 3W bytes. BFP
mantissas are two's complement, mu-law fields are codes as in Section 3.3,
modulation fields are indices and passthrough fields are the components.

4.3 Beats
---------

Packet bytes fill the egress beats in order from byte 0. A packet always
starts at byte 0 of a beat. Inside a packet a beat is partial only when the
packer's flush timeout expires, and then the next record starts at byte 0
of the next beat. Between packets there is no idle beat requirement.

5 Operation
===========

5.1 Throughput and latency
--------------------------

The engine sustains one PRB every two cycles with egress TREADY high: the
ingress accepts a beat every cycle while sections and descriptors are
available. The time from the cycle a PRB's last ingress beat is accepted to
the cycle its header byte is on the egress with TVALID high is at most 48
cycles, with egress TREADY high and the flush timeout at its reset value.

5.2 Flow control
----------------

The pipeline behind the ingress never stalls. The ingress admits the first
beat of a PRB only when the egress FIFO (64 beats) has room for every beat
that the PRBs in flight may still produce. Egress backpressure therefore
fills the FIFO and then lowers s_axis_iq_tready. No data is dropped because
of backpressure.

5.3 Flush timeout
-----------------

Bytes that do not fill a beat wait in the packer. When the oldest PRB header
byte among them has waited the flush timeout (CTRL.FLUSH_TIMEOUT cycles,
reset value 8), the waiting bytes are sent as a partial beat. A value of 0
disables the flush. A new value applies from the cycle after the write's
access phase, and beats already cut leave as they were cut. The flush only
changes how a packet is cut into beats, never its bytes.

5.4 Sections
------------

A section starts when the ingress accepts a beat with the first-beat mark and
pairs it with the descriptor at the head of the descriptor queue (Section
6.2). The stream's enable bit and budget are read from the registers at that
moment and hold for the whole section. A register write during a section
therefore takes effect at the next section of that stream.

Pairing takes place after the marked beat has passed the ingress input
buffer, one cycle after the beat is accepted at the earliest. A STREAM_CFG
write that completes before the cycle in which the marked beat is accepted
applies to its section. A write that completes in that cycle, or while the
beat waits in the input buffer (Section 5.4 below), may or may not apply to
it: the order is free. A beat that does not wait is paired in the cycle after
its acceptance, and a write that completes in that cycle or later does not
apply to it. Every PRB of a section uses one budget.

When CTRL.ENABLE is clear, no new section starts: a marked beat waits until
the enable is set again. A section in progress completes. Beats that are not
part of a section are still discarded.

A marked beat that waits, for the enable or for its descriptor, may be
accepted into the ingress input buffer together with at most one beat after
it. s_axis_iq_tready is then low until the section starts, and no beat of
the waiting section is processed before that. STATUS.IDLE reads 0 while a
beat waits in the buffer.

6 Error handling
================

6.1 Ingress errors
------------------

Each case below is counted in its error counter and sets its sticky status
bit (Section 7). A section that is discarded produces no packet and takes no
sequence number.

======================  =====================================================
Case                    Outcome
======================  =====================================================
Count 0                 Descriptor dropped at the queue head without taking a
                        section; counted as invalid
Invalid otherwise       Paired with its section as usual; the section's beats
                        are discarded up to TLAST or the next marked beat;
                        counted as invalid
Stream disabled         As invalid, counted as disabled. A descriptor that
                        is invalid and names a disabled stream counts only
                        as invalid
TLAST early             The rest of the section is filled with zero
                        components, so the packet holds prb_count PRBs;
                        counted as short. This includes TLAST on beat A
Marked beat inside      The open section ends as if TLAST had come on the
a section               previous beat (zero fill, counted as short), and the
                        marked beat starts the next section
TLAST missing           The section closes after prb_count PRBs; further
                        beats are discarded up to TLAST or the next marked
                        beat; counted once as long, also when the next beat
                        is a marked beat
Unmarked beat where     Discarded; counted once for every such beat,
a section should start  including the beats discarded after a reset
Samples before their    A marked beat waits until a descriptor is queued
descriptor              (Section 5.4)
======================  =====================================================

6.2 Section tags
----------------

Each section is paired with its descriptor by a 4-bit tag, which the sources
set equal on the descriptor and on the section's marked beat and advance by
one for each section. When a marked beat meets the queue head, d = (beat tag
- descriptor tag) modulo 16 decides:

============  ===============================================================
d             Outcome
============  ===============================================================
0             Paired; the section starts
1 to 7        The descriptor's own section was lost: the descriptor is
              dropped, counted as an orphan descriptor, and the marked beat
              meets the next descriptor
8 to 15       The section's descriptor was lost: the section is discarded up
              to TLAST or the next marked beat, counted as an orphan section
============  ===============================================================

Count-0 descriptors are dropped before this comparison. Within the limits
below, a lost marked beat, a lost descriptor or a reset that discards held
descriptors loses only the sections concerned, and every later section meets
its own descriptor. A reset discards at most the 7 descriptors that the
ingress holds (Section 2.3), and a master that drops the descriptor it was
offering at the reset loses one more. A reset alone thus loses at most 8
descriptors for any descriptor master that follows TREADY, whether it offers
its pending descriptor again or drops it.

At most 7 consecutive sections may lose their marked beats, and at most 8
consecutive sections may lose their descriptors, counting those that a
reset discards. After 8 lost marked beats in a row the next marked beat
meets d = 8, its section is discarded as an orphan section, and later
sections are no longer paired with their own descriptors. After 9 lost
descriptors in a row the next marked beat meets d = 7, and later sections
are no longer paired with their own descriptors. A section whose marked beat
has already met one of the later descriptors, before that descriptor was
lost, was discarded then as an orphan section and does not count towards the
run.

6.3 Reset
---------

While rst_n is low every ready and valid output is low. A reset discards
everything in flight and queued: descriptors, beats, PRBs in the pipeline,
packer bytes and the egress FIFO. The packet being sent is cut off without
TLAST, and since the reset is the egress slave's ARESETn too, the slave is
reset with it. Nothing accepted before a reset appears after it, and every
section accepted after it is delivered whole and in order. Registers return
to their reset values and the sequence numbers to 0.

After rst_n is released, s_axis_iq_tready and s_axis_desc_tready are high
from the first rising edge of clk. An APB access may start in the first
cycle after the release. After a reset the ingress discards beats until a
marked beat, so a master that resumes in mid-section cannot pair a section
tail with a descriptor.

7 Registers
===========

7.1 Map
-------

The register map is listed below. Addresses are byte offsets.

==========  ================  ======  =====================================
Offset      Name              Access  Description
==========  ================  ======  =====================================
0x000       ID                RO      0x46484331
0x004       VERSION           RO      0x00010000
0x008       CTRL              RW      Control
0x00C       STATUS            RO/W1C  Idle and sticky error bits
0x010       IRQ_ENABLE        RW      Interrupt enable per error bit
0x020       ERR_INVALID       RO      Invalid descriptors
0x024       ERR_DISABLED      RO      Sections of disabled streams
0x028       ERR_SHORT         RO      Short sections
0x02C       ERR_LONG          RO      Long sections
0x030       ERR_UNMARKED      RO      Unmarked beats discarded
0x034       ERR_ORPHAN_DESC   RO      Descriptors without a section
0x038       ERR_ORPHAN_SEC    RO      Sections without a descriptor
0x040+4n    STREAM_CFG[n]     RW      Stream n enable and budget
0x100+32n   STAT_MOD[n]       RO      Stream n PRBs sent as modulation
0x104+32n   STAT_BFP[n]       RO      Stream n PRBs sent as BFP
0x108+32n   STAT_MULAW[n]     RO      Stream n PRBs sent as mu-law
0x10C+32n   STAT_PASS[n]      RO      Stream n passthrough, mask zero
0x110+32n   STAT_FALLBACK[n]  RO      Stream n fallbacks
==========  ================  ======  =====================================

Every other address in 0x000 to 0xFFF is unmapped, including 0x114+32n to
0x11C+32n.

7.2 Fields
----------

The fields of the read-write and status registers are listed below. Bits not
listed read as zero and ignore writes.

===========  =======  =================  ======  ===============================
Register     Bits     Field              Reset   Description
===========  =======  =================  ======  ===============================
CTRL         0        ENABLE             1       No new section starts when 0
CTRL         1        STATS_CLEAR        0       Write 1 to clear all counters;
                                                 reads 0
CTRL         15:8     FLUSH_TIMEOUT      8       Packer flush timeout, cycles
STATUS       0        IDLE               1       Nothing queued or in flight
STATUS       8        INVALID            0       Sticky, write 1 to clear
STATUS       9        DISABLED           0       Sticky, write 1 to clear
STATUS       10       SHORT              0       Sticky, write 1 to clear
STATUS       11       LONG               0       Sticky, write 1 to clear
STATUS       12       UNMARKED           0       Sticky, write 1 to clear
STATUS       13       ORPHAN_DESC        0       Sticky, write 1 to clear
STATUS       14       ORPHAN_SEC         0       Sticky, write 1 to clear
IRQ_ENABLE   14:8     ENABLE             0       Enables of STATUS bits 14:8
STREAM_CFG   0        ENABLE             1       Stream enable
STREAM_CFG   12:8     BUDGET             12      Error budget B
===========  =======  =================  ======  ===============================

The irq output is high while any STATUS bit from 8 to 14 and its IRQ_ENABLE
bit are both set.

STATUS.IDLE is 1 when no descriptor is queued, no beat is in either skid
buffer, no section is open (including a zero fill or a discard), no PRB is
in the pipeline, and the packer, its output buffer, the egress FIFO and the
egress output register are empty. Software can clear CTRL.ENABLE, wait for
IDLE and then reset the block without losing an accepted section.

7.3 Counters
------------

Error counters and statistics counters are 32 bits and wrap. Writing 1 to
CTRL.STATS_CLEAR sets every error and statistics counter to zero; sticky
status bits are not affected. Where requests meet on one counter the outcome
is:

* A read returns the count as it stands in the first cycle of its access
  phase, so the cycle in which the count changes (below) decides whether a
  read includes an event.
* A clear in the same cycle as an increment wins: the counter reads 0
  afterwards.
* Two events of one counter never meet, since at most one PRB is selected
  every two cycles and each ingress error counts at most once per cycle.

A sticky bit that is set by an error in the same cycle as a write 1 to clear
it stays set.

The cycle from which each counter includes its event is listed below. A read
whose access phase starts in that cycle or later returns the new count, and
a read whose access phase starts earlier returns the old one. A sticky
status bit is set from the same cycle as its error counter.

=====================  ======================================================
Counter                First cycle that includes the event
=====================  ======================================================
Statistics counter     A + 21, where A is the cycle in which the ingress
                       acts on the PRB's beat B, or produces it when beat B
                       is zero-filled
Error counter          A + 2, where A is the cycle in which the ingress acts
                       on the beat or descriptor that causes the error
=====================  ======================================================

The ingress acts on a sample beat no earlier than the cycle after its port
transfer, so an error counter never changes before the third cycle after
that transfer. It acts in exactly the cycle after the transfer when no
earlier beat waits in its input buffer and the beat is an unmarked beat
outside a section, or a beat whose section's descriptor is already queued
while the egress FIFO has room for the PRB's reservation. An error
counter then includes the event from the third cycle after the transfer.

The ingress acts on a PRB's beat B in the cycle after its transfer when no
earlier beat waits in the input buffer. A statistics counter then includes
the PRB from the 22nd cycle after that transfer.

The ingress produces the zero beats of a fill one a cycle, from the cycle
after it acts on the beat that ended the section (the beat with TLAST or
the next marked beat). The first beat of each PRB waits, as a sample beat
does, until the egress FIFO has room for the PRB's reservation. When no beat
of the fill waits, a zero-filled beat B is produced n cycles after the
ingress acts on the beat that ended the section, where n is the number of
zero beats up to and including it.

8 Observation points for verification
=====================================

The net ``check_res`` of ``fhc_top``, valid when ``check_res_valid`` is high,
carries one inline check result per PRB as the packed struct
``fhc_check_res_t`` of ``fhc_pkg``. Its ``pass`` field holds one bit per
compressed candidate in mask order. Bits 6:1 do not depend on the mask, and
bit 0 is 0 whenever mask bit 0 is clear (Section 3.4);
``sig_energy`` is S and ``err_energy`` holds E for BFP 8, mu-law 8, BFP 9,
mu-law 10, BFP 12 and BFP 14, in that order. Results appear in PRB order.
The result of a PRB is on ``check_res`` in cycle A + 18, with A as in
Section 7.3, which is three cycles before its statistics counter includes
it.
A testbench may read these nets to compare the inline decompressor with a
model; they are not ports.
