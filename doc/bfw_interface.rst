===================================================
Reuss-FHC Beamforming Weight Applicator Interface
===================================================

1 Overview
==========

The beamforming weight applicator sits on the radio-unit side of the
fronthaul, after decompression, in the downlink. For every resource element
(RE) r of a section it maps the L layer samples x[l][r] onto the samples of
every antenna a:

   y[a][r] = sum over l < L of w[b_l][a] * x[l][r]

where b_l is the beam that the section's descriptor names for layer l and
w[b][a] is the complex weight of antenna a in beam b. The weights are held
in an on-chip beam table of 256 beams that software loads through a weight
port. The block is a top of its own (``fhc_bfw_top``, file list
``rtl/fhc_bfw.f``) and needs neither of the other two blocks.

The block is built from the units below. Sample beats are written into one
of two PRB slots while the sequencer computes the PRB in the other. The
sequencer runs one step a cycle: a PRB of L layers is two passes (REs 0 to
5, then REs 6 to 11) of L steps, one a layer. Each step reads one sample
beat and one beam row, and 64 lanes of six complex multiply-accumulators
each add the products of the step. The last step of a pass rounds the sums
into one of three result slots, from which the egress sends one RE of every
antenna a beat.

==========================  ==================================================
Unit                        Function
==========================  ==================================================
``fhc_bfw_ingress``         Descriptor queue, field checks, pairing of
                            sections with descriptors, framing, zero fill
                            and discard, PRB jobs
``fhc_bfw_prb_buffer``      Two PRB slots of 32 sample beats on register
                            files, slot ownership and job order
``fhc_bfw_beam_table``      256 beams of 64 weights on one-port RAM, valid
                            bits, weight staging and framing checks
``fhc_bfw_sequencer``       Steps, passes, result credits and the PRB
                            boundaries at which weights are written
``fhc_bfw_mac_array``       64 lanes (``fhc_bfw_lane``) of six complex
                            multiply-accumulators, rounding and saturation
``fhc_bfw_egress``          Three result slots, output register, TUSER and
                            TLAST, credit return
``fhc_bfw_regs``            APB4 registers, counters and interrupt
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

The table below lists the global signals.

=========  =====  =====  ====================================================
Signal     Dir    Width  Description
=========  =====  =====  ====================================================
clk        in     1      Clock, 368.64 MHz nominal
rst_n      in     1      Active-low reset, asynchronous assert
irq        out    1      Level interrupt, OR of enabled sticky event bits
=========  =====  =====  ====================================================

2.2 Section descriptors
-----------------------

One descriptor is sent for each section, in the same order as the sections.
The queue holds desc_depth descriptors (Section 10). Section 3 gives the
layout.

====================  =====  =====  ==========================================
Signal                Dir    Width  Description
====================  =====  =====  ==========================================
s_axis_desc_tvalid    in     1      Descriptor valid
s_axis_desc_tready    out    1      Descriptor accepted when high with TVALID
s_axis_desc_tdata     in     192    Descriptor
====================  =====  =====  ==========================================

2.3 Layer samples
-----------------

The sample port carries the sections back to back in descriptor order. A
section is sent PRB by PRB, a PRB layer by layer from layer 0 to L-1, and a
layer as two beats, REs 0 to 5 and then REs 6 to 11. A PRB of L layers is
therefore 2L beats, and beat 2l + k of a PRB carries half k of layer l.

==================  =====  =====  ===========================================
Signal              Dir    Width  Description
==================  =====  =====  ===========================================
s_axis_iq_tvalid    in     1      Beat valid
s_axis_iq_tready    out    1      Beat accepted when high with TVALID
s_axis_iq_tdata     in     192    Six REs
s_axis_iq_tuser     in     5      Bit 0 first-beat mark, bits 4:1 section tag
s_axis_iq_tlast     in     1      Last beat of the section
==================  =====  =====  ===========================================

RE i of a beat (i from 0 to 5) holds its in-phase component in
``tdata[32i+15:32i]`` and its quadrature component in ``tdata[32i+31:32i+16]``,
both signed 16-bit values. TUSER bit 0 is set on the first beat of every
section and on no other beat. TUSER bits 4:1 carry the section tag on that
beat and are ignored on the others. TLAST is set on the last beat of every
section.

2.4 Beam weights
----------------

A beam is sent as one transfer of A/8 beats for A antennas (8 beats at 64
antennas). Beat j holds the weights of antennas 8j to 8j+7.

===================  =====  =====  ==========================================
Signal               Dir    Width  Description
===================  =====  =====  ==========================================
s_axis_bfw_tvalid    in     1      Beat valid
s_axis_bfw_tready    out    1      Beat accepted when high with TVALID
s_axis_bfw_tdata     in     256    Eight weights
s_axis_bfw_tuser     in     8      Beam ID, the same on every beat
s_axis_bfw_tlast     in     1      Last beat of the transfer
===================  =====  =====  ==========================================

Weight i of a beat (i from 0 to 7) belongs to antenna 8j + i and holds its
in-phase part in ``tdata[32i+15:32i]`` and its quadrature part in
``tdata[32i+31:32i+16]``, both signed Q1.15 values (-1 to 1 - 2^-15).

2.5 Antenna output
------------------

Every output beat carries one RE of every antenna. A PRB is 12 beats in RE
order, and the PRBs of a section leave in PRB order.

===================  =====  =====  ==========================================
Signal               Dir    Width  Description
===================  =====  =====  ==========================================
m_axis_out_tvalid    out    1      Beat valid
m_axis_out_tready    in     1      Beat taken when high with TVALID
m_axis_out_tdata     out    32A    One RE of every antenna (2,048 bits at 64)
m_axis_out_tuser     out    32     Beat sideband, below
m_axis_out_tlast     out    1      Last beat of the section
===================  =====  =====  ==========================================

Antenna a holds its in-phase component in ``tdata[32a+15:32a]`` and its
quadrature component in ``tdata[32a+31:32a+16]``. The TUSER fields are
listed below.

=========  ===========  =====================================================
Bits       Field        Description
=========  ===========  =====================================================
15:0       section_id   From the descriptor
24:16      prb          PRB number, start_prb for the first PRB of the
                        section and one more for each PRB after it
28:25      re           RE index within the PRB, 0 to 11
29         saturated    Some component of the beat was saturated
31:30      reserved     Zero
=========  ===========  =====================================================

TVALID, once asserted, stays asserted with TDATA, TUSER and TLAST stable
until the beat is taken.

2.6 APB4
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

Writes complete with zero wait states and reads with one, so PREADY is low
in the first cycle of a read's access phase. A master must wait for PREADY
in every case. A write updates only the bytes whose PSTRB bit is set. An
access to an unmapped address completes with PSLVERR set, returns zero on a
read and changes nothing. A write to a read-only register is ignored without
an error.

3 Descriptors
=============

3.1 Layout
----------

The descriptor fields are listed below. Reserved bits are ignored.

=========  ===========  =====================================================
Bits       Field        Description
=========  ===========  =====================================================
8l+7:8l    beam[l]      Beam ID of layer l, for l from 0 to 15
143:128    section_id   Opaque section ID, returned in the output TUSER
147:144    tag          Section tag, matched against sample TUSER bits 4:1
156:148    start_prb    First PRB number of the section
165:157    prb_count    Number of PRBs in the section
170:166    layers       Layer count L
174:171    shift        Output shift S, 0 to 15
191:175    reserved
=========  ===========  =====================================================

Beam fields at or above L are ignored.

3.2 Validity
------------

A descriptor whose layers or prb_count field is zero is dropped when it
reaches the head of the queue. It takes no section and is counted as
dropped. This check comes before every other one.

Any other descriptor is invalid when one of the following holds:

* L is above the largest layer count (16 in the shipped configuration).
* start_prb + prb_count is above the PRB limit (273 in the shipped
  configuration).
* One of beam[0] to beam[L-1] is at or above the beam count (256 in the
  shipped configuration, so this cannot happen there).

An invalid descriptor is paired with its section as usual (Section 7.2),
the section's beats are discarded up to TLAST or the next marked beat, and
it is counted once as invalid. It produces no output.

4 Arithmetic
============

Samples are signed 16-bit I and Q. Weights are signed Q1.15 I and Q. Every
complex product is exact:

   (wi + j wq)(xi + j xq) = (wi xi - wq xq) + j (wi xq + wq xi)

and each component of it needs 33 bits. The sum over up to 16 layers is
exact too, in 37 bits. Nothing is rounded before the last layer.

Each output component is the sum v divided by 2^n, with n = 15 + S, rounded
to the nearest integer with ties to even, and saturated to the range -32768
to 32767. In integer terms, with q = floor(v / 2^n) and remainder
r = v - q 2^n, the result is q + 1 when r > 2^(n-1), or when r = 2^(n-1)
and q is odd, and q otherwise. A component is saturated when that result
lies outside the range, and it is then replaced by -32768 or 32767. An
output beat whose 2A components include any saturated one has its TUSER
saturated bit set and is counted. The largest sum magnitude is 2^35 (16
layers of products of -32768 by -32768), so a component can saturate only at
S = 5 or less.

A layer whose beam is not loaded (Section 6) is computed with zero weights
for every antenna, so it adds nothing to the sums.

5 Operation
===========

5.1 Sections and PRBs
---------------------

A section starts when its marked beat is paired with a valid descriptor
(Section 7.2). Its PRBs are collected in the PRB slots, and each full PRB
becomes a job for the sequencer. Every section that starts produces exactly
prb_count PRBs of 12 beats on the output, with TLAST on the last beat of
the last PRB, whatever framing errors its samples carry (Section 7.1). The
PRBs of all sections leave in the order in which their sections started,
and no PRB is lost, repeated or reordered.

Each PRB is computed with one state of the beam table for all its layers
and both passes, because weights are written only at PRB boundaries
(Section 6.2).

5.2 Throughput and latency
--------------------------

The sequencer issues one step a cycle, so a PRB of L layers takes 2L step
cycles, and the egress sends one beat a cycle, so a PRB takes at least 12
output cycles. With the output ready and no weight writes, the block
sustains one PRB every max(2L, 12) cycles. At L = 16 the samples arrive
at one beat a cycle and s_axis_iq_tready stays high, except while both PRB
slots hold PRBs whose last step has not yet issued.

A weight write takes one step cycle at a PRB boundary, so one beam written
per PRB adds at most one cycle to that PRB.

The last step of a pass is issued only when a result slot is free, so no
step ever waits inside the MAC pipeline. Its results reach the result slot
D = 7 cycles after the step is issued. Three result slots then sustain a
pass every six cycles.

The latency from the cycle in which a PRB's last sample beat is accepted to
the cycle in which its first output beat is valid is at most 48 cycles at
full load with the output ready.

5.3 Flow control
----------------

The ingress holds s_axis_iq_tready low while no PRB slot is free, while a
marked beat waits for its descriptor or for CTRL.ENABLE, and while it fills
a short section with zero samples. The sample port has a two-beat input
buffer, so s_axis_iq_tready falls no later than the second cycle after such
a stall begins, and up to two further beats can be taken and held until the
ingress resumes. While the beat at the head of the buffer waits,
s_axis_iq_tready is low from its second cycle at the head up to and
including the cycle in which the ingress takes it, and high in the cycle
after. The egress holds its beats while m_axis_out_tready is low, and the
sequencer stops before a pass's last step when no result slot is free, so
output backpressure reaches the sample port through the slots and never
loses data.

5.4 Enable
----------

While CTRL.ENABLE is clear, s_axis_desc_tready is low and no new section
starts: a marked beat waits until the enable is set again. A section in
progress completes, and PRBs already collected are computed and sent.
Weight transfers are taken whatever the enable is. A write that changes
the enable takes effect in the cycle after its access phase. Whether a
marked beat that meets the head of the queue in that cycle starts its
section is free.

6 Beam table
============

6.1 Weight transfers
--------------------

A transfer is gathered beat by beat into a staging register and, once its
last beat is accepted, written into the beam's row in one cycle. The beam's
valid bit is set by that write. s_axis_bfw_tready is low while the staging
register holds a complete beam not yet written.

A transfer is discarded and counted as discarded, with nothing of it
written, in each of the cases below. A discarded transfer ends at the first
beat with TLAST, and the next beat starts a new transfer.

* Its beam ID is at or above the beam count.
* TUSER changes within the transfer.
* TLAST comes before the A/8-th beat.
* The A/8-th beat has no TLAST. The beats after it are discarded up to and
  including the next beat with TLAST.

Each discarded transfer is counted once. Two transfers to one beam are
written in the order of their last beats, so the later one holds.

6.2 Write timing
----------------

A complete beam is written at the first PRB boundary after its last beat.
A PRB boundary is a cycle in which the sequencer issues no step and no PRB
is in progress, that is, between the last step of one PRB and the first
step of the next, or any cycle in which no PRB is waiting. Both passes of
every PRB therefore read the same weights. Which PRB is the first to use a
written beam is free. Every PRB that issues its first step after the write
uses it. A PRB uses every transfer whose last beat was accepted before the
cycle in which the PRB's last sample beat was accepted (for a zero-filled
PRB, the beat that ended its section).

6.3 Clearing the table
----------------------

Writing 1 to CTRL.CLEAR_BEAMS clears every valid bit at the first PRB
boundary from the cycle after the write's access phase on. The outcomes
where a clear meets weight transfers are as follows.

* A transfer whose last beat was accepted in or before the access phase
  cycle and that is not yet written when the clear applies is discarded and
  counted as discarded. A write and a clear that fall on the same PRB
  boundary count as a transfer not yet written.
* s_axis_bfw_tready is low from the cycle after the access phase until the
  clear has applied. A transfer that is partly received then resumes and is
  written after the clear.
* A transfer written before the clear applies is cleared with the rest.
* A second CLEAR_BEAMS write before the first has applied has no further
  effect.

After a clear every beam reads as not loaded until it is written again.

6.4 Unloaded beams
------------------

A layer whose beam's valid bit is clear when its PRB is computed uses zero
weights. It is counted once for each PRB and layer, and sets the UNLOADED
status bit.

7 Error handling
================

7.1 Sample and descriptor errors
--------------------------------

Each case below is counted in its counter and sets its sticky status bit
(Section 9). A section that is discarded produces no output.

======================  =====================================================
Case                    Outcome
======================  =====================================================
Layers or count 0       Descriptor dropped at the queue head without taking
                        a section; counted as dropped
Invalid otherwise       Paired with its section as usual; the section's
                        beats are discarded up to TLAST or the next marked
                        beat; counted as invalid
TLAST early             The rest of the section is filled with zero samples,
                        so the output holds prb_count PRBs; counted as short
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
descriptor
======================  =====================================================

A zero-filled PRB is computed like any other, and its filled layers are
zero samples. A PRB whose beats all came before the end of the section
keeps them.

7.2 Section tags
----------------

Each section is paired with its descriptor by a 4-bit tag, which the
sources set equal on the descriptor and on the section's marked beat and
advance by one for each section. When a marked beat meets the queue head,
d = (beat tag - descriptor tag) modulo 16 decides:

============  ===============================================================
d             Outcome
============  ===============================================================
0             Paired. The section starts if the descriptor is valid, and is
              discarded as invalid otherwise
1 to 7        The descriptor's own section was lost: the descriptor is
              dropped, counted as an orphan descriptor, and the marked beat
              meets the next descriptor
8 to 15       The section's descriptor was lost: the section is discarded up
              to TLAST or the next marked beat, counted as an orphan section
============  ===============================================================

Descriptors with layers or count 0 are dropped before this comparison.

A reset discards the queued descriptors, and the master may also drop the
descriptor that it was offering. With the queue depth within its limit
(Section 10), a reset loses at most eight descriptors whose sections have
not started. For any master that follows TREADY, and unless descriptors
were lost just before the reset, every section after it therefore meets its
own descriptor or is discarded as an orphan section, and the block does not
stall.

Lost marked beats are recovered through orphan descriptors as long as at
most 7 consecutive sections lose theirs. After eight or more, later
sections are discarded as orphan sections or paired with a descriptor of
another section. Lost descriptors are recovered through orphan sections as
long as at most 8 consecutive sections lose theirs, counting those that a
reset discards. After nine or more, later sections are no longer paired
with their own descriptors. A section whose marked beat has already met one
of the later descriptors, before that descriptor was lost, was discarded
then as an orphan section and does not count towards the run.

8 Reset
=======

While rst_n is low, s_axis_desc_tready, s_axis_iq_tready,
s_axis_bfw_tready and m_axis_out_tvalid are low. A reset discards
everything in flight and queued: descriptors, sample beats, PRBs in the
slots and the pipeline, results, the output beat, the staged beam and any
partly received weight transfer. It clears every beam's valid bit, because
the RAM contents are not trusted after a reset, so every beam must be
written again. Registers and counters return to their reset values. The
output section being sent is cut off without TLAST, and since the reset is
the output slave's ARESETn too, the slave is reset with it.

After rst_n is released, the three TREADY outputs are high from the first
rising edge of clk (s_axis_desc_tready only while CTRL.ENABLE is set), and
an APB access may start in the first cycle after the release. After a
reset the ingress discards sample beats until a marked beat, so a master
that resumes in mid-section cannot pair a section tail with a descriptor.

9 Registers
===========

9.1 Map
-------

The register map is listed below. Addresses are byte offsets. Every other
address from 0x000 to 0xFFF is unmapped.

==========  ===================  ======  ====================================
Offset      Name                 Access  Description
==========  ===================  ======  ====================================
0x000       ID                   RO      0x42465731
0x004       VERSION              RO      0x00010000
0x008       CTRL                 RW      Control
0x00C       STATUS               RO/W1C  Idle and sticky event bits
0x010       IRQ_ENABLE           RW      Interrupt enable per event bit
0x014       CONFIG               RO      Configuration of the build
0x020       SECTIONS             RO      Sections sent
0x024       PRBS                 RO      PRBs sent
0x028       BEATS                RO      Output beats sent
0x02C       SATURATED            RO      Output beats sent with saturation
0x030       DROPPED              RO      Descriptors with layers or count 0
0x034       INVALID              RO      Invalid descriptors
0x038       SHORT                RO      Short sections
0x03C       LONG                 RO      Long sections
0x040       ORPHAN_DESC          RO      Descriptors without a section
0x044       ORPHAN_SEC           RO      Sections without a descriptor
0x048       UNMARKED             RO      Unmarked beats discarded
0x04C       UNLOADED             RO      PRB layers with an unloaded beam
0x050       WEIGHTS_WRITTEN      RO      Weight transfers written
0x054       WEIGHTS_DISCARDED    RO      Weight transfers discarded
==========  ===================  ======  ====================================

9.2 Fields
----------

The fields of the control and status registers are listed below. Bits not
listed read as zero and ignore writes.

===========  =====  ================  =====  ==================================
Register     Bits   Field             Reset  Description
===========  =====  ================  =====  ==================================
CTRL         0      ENABLE            1      No new section starts when 0
CTRL         1      CLEAR_BEAMS       0      Write 1 to clear every valid bit;
                                             reads 0
CTRL         2      STATS_CLEAR       0      Write 1 to clear every counter;
                                             reads 0
STATUS       0      IDLE              1      Nothing queued or in flight
STATUS       8      DROPPED           0      Sticky, write 1 to clear
STATUS       9      INVALID           0      Sticky, write 1 to clear
STATUS       10     SHORT             0      Sticky, write 1 to clear
STATUS       11     LONG              0      Sticky, write 1 to clear
STATUS       12     UNMARKED          0      Sticky, write 1 to clear
STATUS       13     ORPHAN_DESC       0      Sticky, write 1 to clear
STATUS       14     ORPHAN_SEC        0      Sticky, write 1 to clear
STATUS       15     UNLOADED          0      Sticky, write 1 to clear
STATUS       16     WEIGHT_DISCARD    0      Sticky, write 1 to clear
STATUS       17     SATURATED         0      Sticky, write 1 to clear
IRQ_ENABLE   17:8   ENABLE            0      Enables of STATUS bits 17:8
CONFIG       7:0    ANTENNAS          A      Antenna count
CONFIG       15:8   LAYERS            16     Largest layer count
CONFIG       31:16  BEAMS             256    Beam count
===========  =====  ================  =====  ==================================

The irq output is high while any STATUS bit from 8 to 17 and its IRQ_ENABLE
bit are both set. A write 1 to clear takes effect in the second cycle after
its access phase, and irq follows in the same cycle. A sticky bit reads 1,
and irq is high if the bit is enabled, no later than the fourth cycle after
the port transfer that completes its event (for example the last beat of a
discarded weight transfer, or the output beat that saturates). DROPPED and
UNLOADED have no such bound, because their events happen inside the block
(a descriptor reaching the head of the queue, a PRB's first step).

The events of the sample port are completed by the sample beats listed
below.

===========  ==================================================================
Bit          Sample beat
===========  ==================================================================
INVALID      The marked beat that pairs with an invalid descriptor
SHORT        The beat with TLAST that ends the section early, or the marked
             beat that ends the open section
LONG         The section's last expected beat, which has no TLAST
UNMARKED     The discarded unmarked beat
ORPHAN_DESC  The marked beat whose tag drops the descriptor
ORPHAN_SEC   The marked beat of the discarded section
===========  ==================================================================

For these six bits only the cycles in which s_axis_iq_tready is high are
counted towards the four. The beat can wait in the input buffer behind a
zero fill, for a PRB slot, for its descriptor or for CTRL.ENABLE, and
s_axis_iq_tready is low while it waits (Section 5.3), so the wait is not
counted. An event whose beat does not wait shows no later than the fourth
cycle after the beat's transfer.

STATUS.IDLE is 1 when no descriptor is queued, no sample beat is held, no
section is open (including a zero fill or a discard up to TLAST), both PRB
slots are empty, no step, result or output beat is in flight, no weight
transfer is partly received or staged, and no clear is pending. The wait
for a marked beat after a reset does not count as open. Software can clear
CTRL.ENABLE, wait for IDLE and then reset the block without losing an
accepted section. Note that a descriptor queued for a section that has not
started, or a marked beat waiting for the enable, keeps IDLE low while the
enable is clear, so both sources must first be stopped at a section
boundary.

9.3 Counters
------------

The counters are 32 bits wide and wrap. Each counts the events below.

=================  ==========================================================
Counter            Event
=================  ==========================================================
SECTIONS           An output beat with TLAST is taken
PRBS               The 12th beat of a PRB is taken
BEATS              An output beat is taken
SATURATED          An output beat with the saturated bit is taken
DROPPED            A descriptor is dropped for layers or count 0
INVALID            An invalid descriptor is paired with its section
SHORT              A section ends early (Section 7.1)
LONG               A section's last expected beat has no TLAST
ORPHAN_DESC        A descriptor is dropped by the tag rule
ORPHAN_SEC         A section is discarded by the tag rule
UNMARKED           An unmarked beat is discarded where a section should start
UNLOADED           A PRB computes a layer whose beam is not loaded
WEIGHTS_WRITTEN    A complete transfer is written into the table
WEIGHTS_DISCARDED  A transfer is discarded (Sections 6.1 and 6.3)
=================  ==========================================================

Writing 1 to CTRL.STATS_CLEAR sets every counter to zero. Sticky status
bits are not affected. Where requests meet on one counter or bit the
outcome is:

* A read in the cycle in which the counter increments returns either the old
  or the new value. The order is free.
* A clear in the same cycle as an increment wins, so the counter reads 0
  afterwards. An event is counted before the clear if its bound from
  Section 9.2 falls in or before the write's access phase, and after it if
  its port transfer falls after the access phase. Otherwise the order is
  free.
* Two events of one counter never meet, because every counter's event
  happens at most once a cycle.
* A sticky bit that is set by an event in the same cycle as a write 1 to
  clear it stays set.

10 Configuration
================

The block takes one configuration struct, ``fhc_bfw_cfg_t``, whose fields
are listed below. Elaboration stops on a value outside its range.

=============  =========  ===================================================
Field          Shipped    Range and use
=============  =========  ===================================================
antennas       64         Multiple of 8, up to 255. Sets the output width
                          (32 bits an antenna), the lanes and the beats a
                          weight transfer
max_layers     16         1 to 16. Descriptors with more layers are invalid
beams          256        1 to 256. Beam IDs at or above it are refused
prb_limit      273        Largest start_prb + prb_count
desc_depth     7          Descriptor queue depth, 2 to 7. The upper limit,
                          2**(tag width - 1) - 1, keeps a reset alone
                          within the limit of 8 lost descriptors
                          (Section 7.2)
counter_w      32         Counter width, 2 to 32. Only tests change it
enable_reset   1          Reset value of CTRL.ENABLE
=============  =========  ===================================================

The layout is run at a reduced size that changes the antenna count only
(``FHC_BFW_CFG_SMALL``, 8 antennas), so every control unit and the datapath
of each lane are those of the shipped size.
