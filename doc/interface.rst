Jinghu-RDC Interface Specification
==================================

Design
------

Jinghu-RDC is the digital back end of an iterative-detection hard-disk read
channel. On the write side it takes 4 KiB sectors from the host on an
AXI4-Stream port, adds a CRC, a modulation code, a Reed-Solomon (RS) code and a
quasi-cyclic LDPC code, and sends framed NRZ bits to the write driver. On the
read side it takes ADC samples, equalizes and times them, detects them with a
Viterbi detector and, where the LDPC checks are not all satisfied, iterates the
sector between a soft-output detector (SISO) and an LDPC decoder. RS decoding
finishes every sector, and sectors leave on the read stream in the order in
which they were read, each with one status record.

A disk formatter drives the gates and a sector-descriptor FIFO. Firmware
programs the block through APB4 registers. This document gives everything you
see at the ports and registers. The algorithms behind them are in the front
end, detector and decoder specifications.

::

               APB4 --> jh_regs --> parameter sets, statistics, irq_o
   descriptors, gates --> jh_recov --> status to the formatter
    AXI-S write data --> jh_wenc --> NRZ write bits
                 ADC --> jh_fe --> jh_vit --> early decisions --> jh_tr --> PI code
                           |         |  decisions, syndrome        | sync, bit index
                           v         v                             v
                         jh_sbuf (slots, LLR contexts, entries) <-- jh_isched
                           ^    ^               ^
                     jh_siso  jh_ldpc       jh_rsdec --> AXI-S read data, status

Builds
------

One RTL source serves both shipped builds. The top-level parameter ``BUILD``
selects the build, and ``jh_pkg`` derives every width and count from it. A
third value (``BUILD_PROOF``) is used only by the formal proofs.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large (``BUILD_LARGE``)
     - Small (``BUILD_SMALL``)
   * - ADC samples and NRZ bits per clock (L)
     - 8
     - 4
   * - SISO bits per clock
     - 32
     - 16
   * - Decoder rows per clock
     - 256
     - 128
   * - Sample slots
     - 6
     - 6
   * - LLR contexts
     - 2
     - 2
   * - Decision entries
     - 8
     - 8
   * - Clocks for one codeword to arrive (35,328 / L)
     - 4,416
     - 8,832
   * - Shortest read gate spacing (``GATE_CLOCKS``)
     - 4,480
     - 8,960

The reference clock is 320 MHz in both builds.

Clock and reset
---------------

The block has one clock, ``clk_i``. Every input is sampled and every output
changes on its rising edge. There is no other clock domain.

``rst_ni`` is an asynchronous active-low reset. It asserts inside the block at
once and is released through a two-flop synchronizer, so the block leaves
reset on the second rising edge of ``clk_i`` after ``rst_ni`` rises. A hardware
reset returns every register to its reset value, empties every queue and
memory owner, sets the next sequence tag to 0, arms the block
(``STATUS.ARMED`` = 1) and drives every output to 0.
While the block is in reset ``pready_o``, ``desc_ready_o``, ``s_wr_tready_o``,
``m_rd_tvalid_o``, ``m_st_tvalid_o`` and ``fmt_status_valid_o`` are low, so no
port accepts or offers a transfer. In the first cycle after reset every port
works normally. An APB access in that cycle completes.

Writing 1 to ``CTRL.SOFT_RESET`` gives a datapath soft reset. It drives the
internal flush pulse for exactly one clock, in the cycle after the APB access
phase that wrote it. The registers, the parameter sets, the statistics and the
interrupt state are not affected. Every other unit returns to idle, with these
exceptions:

* The read stream closes the packet in progress. The beat already presented
  stays on the bus until it is transferred, the remaining beats carry zero
  data, the last one carries TLAST, and the sector gets a status record with
  code ``SC_FLUSHED``. A packet is in progress from the cycle in which its
  first beat is presented until its TLAST transfer, so a packet whose TLAST
  transfers in the pulse clock is not in progress.
* Status records of sectors whose TLAST was transferred before the pulse are
  still delivered. These sectors, and the sector of a closed packet, stay in
  flight for the read limit (see Descriptor FIFO and gate pairing) until their
  records transfer, also after a rearm.
* The write stream keeps its position in the packet in progress and the count
  of packets still owed to write descriptors accepted before the pulse. It
  accepts and discards those beats and packets and pairs no new descriptor
  with them.

Every other sector in flight and every queued descriptor is discarded. Their
tags are reported in ``FLUSH_RANGE`` and the block is disarmed (see
Descriptor FIFO and gate pairing). The block raises event ``EV_FLUSHED``
for exactly one clock. When a packet was in progress, that is the clock in
which the closed packet's TLAST beat transfers (``m_rd_tvalid_o``,
``m_rd_tready_i`` and ``m_rd_tlast_o`` high), which is also the clock in which
its ``SC_FLUSHED`` record is queued. When no packet was in progress, it is the
cycle after the pulse. ``STATUS.FLUSHING`` is 1 from the pulse until that
event.
``nrz_enable_o`` falls in the cycle after the pulse, even while the write gate
is still high, and the 2T pattern does not continue. The NRZ output stays idle
until the next write sector, which starts at a later gate rise, so a gate that
stays high through the pulse writes nothing more. No descriptor is accepted in
the pulse cycle.
The first cycle after the soft reset is the cycle after the pulse.

Top-level ports
---------------

Every port belongs to ``clk_i``. Multi-lane ports are in time order, so lane 0
is the earliest sample or bit of the clock.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``adc_sample_i``
     - in
     - L x 6
     - Signed ADC samples of this clock, lane 0 earliest
   * - ``pi_code_o``
     - out
     - 7
     - Phase-interpolator code, 128 steps per bit period, wrapping
   * - ``nrz_o``
     - out
     - L
     - NRZ write bits, bit 0 written first, 1 is positive magnetization
   * - ``nrz_enable_o``
     - out
     - 1
     - Write current enable, ``nrz_o`` is 0 while it is low
   * - ``rd_gate_i``
     - in
     - 1
     - Read gate from the formatter
   * - ``wr_gate_i``
     - in
     - 1
     - Write gate from the formatter
   * - ``servo_gate_i``
     - in
     - 1
     - High while the head passes a servo wedge
   * - ``desc_valid_i``
     - in
     - 1
     - Descriptor valid
   * - ``desc_ready_o``
     - out
     - 1
     - Descriptor FIFO can accept
   * - ``desc_i``
     - in
     - 70
     - Sector descriptor (``jh_desc_t``)
   * - ``fmt_status_valid_o``
     - out
     - 1
     - One-clock pulse with a sector result for the formatter
   * - ``fmt_status_o``
     - out
     - 15
     - Sector result (``jh_fmt_status_t``)
   * - ``s_wr_tvalid_i``
     - in
     - 1
     - Host write stream valid
   * - ``s_wr_tready_o``
     - out
     - 1
     - Host write stream ready
   * - ``s_wr_tdata_i``
     - in
     - 64
     - Write data, 8 bytes, byte 0 in bits 7:0
   * - ``s_wr_tlast_i``
     - in
     - 1
     - Last beat of a packet
   * - ``s_wr_tuser_i``
     - in
     - 16
     - LBA[15:0] of the packet's sector
   * - ``m_rd_tvalid_o``
     - out
     - 1
     - Host read stream valid
   * - ``m_rd_tready_i``
     - in
     - 1
     - Host read stream ready
   * - ``m_rd_tdata_o``
     - out
     - 64
     - Read data, same byte order as the write stream
   * - ``m_rd_tlast_o``
     - out
     - 1
     - Beat 511 of a sector
   * - ``m_rd_tuser_o``
     - out
     - 8
     - Sequence tag of the sector
   * - ``m_st_tvalid_o``
     - out
     - 1
     - Status record valid
   * - ``m_st_tready_i``
     - in
     - 1
     - Status record ready
   * - ``m_st_tdata_o``
     - out
     - 128
     - Status record (``jh_status_t`` in bits 100:0, upper bits zero), 0 while
       ``m_st_tvalid_o`` is low
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready_o``
     - out
     - 1
     - High whenever the block is out of reset
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, valid in the access phase of a read
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error, valid in the access phase
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, active high

The AXI4-Stream ports follow the usual rules. A beat transfers in a cycle in
which TVALID and TREADY are both high, and TVALID, TDATA, TLAST and TUSER do
not change while TVALID is high and TREADY is low.

Sector format
-------------

This section gives the exact bit-level format. The write path builds it, and
the read path undoes it in reverse.

Host data
~~~~~~~~~

A sector holds 4,096 bytes in 512 beats of 64 bits. Byte b of the sector is
``tdata[8*(b%8)+7 : 8*(b%8)]`` of beat b/8. Beat 0 comes first and TLAST is on
beat 511. The read stream uses the same layout. The data bit stream
d_0 .. d_32767 takes each byte MSB first, so d_(8b+j) is bit 7-j of byte b.

CRC
~~~

The CRC-32 uses the polynomial 0x04C11DB7, not reflected, processed MSB first
over d_0 .. d_32767. The register is preset to
``LBA[31:0] ^ {LBA[47:32], 16'h0000}``, and there is no final XOR. The 32 CRC
bits follow the data, register bit 31 first. Eight zero bits follow the CRC,
which gives 32,808 bits or 2,734 twelve-bit symbols.

Mask modulation code
~~~~~~~~~~~~~~~~~~~~

The 32,808 bits and 8 more zero bits make 32,816 bits, which are read as 2,051
sixteen-bit data words, MSB first. Superblocks 0 to 7 hold 228 data words each
and superblock 8 holds the last 227. The candidate masks are
m_c = {8'h96, c[7:0]} for c = 0 .. 255. A data word d excludes candidate c when
d = m_c or d = ~m_c. The mask of a superblock is the smallest c that none of
its words excludes. A superblock is written as its mask m followed by d XOR m
for each of its words in order. The output is 2,060 words, or 32,960 bits,
MSB first.

Reed-Solomon code
~~~~~~~~~~~~~~~~~

The RS code is over GF(2^12) with the primitive polynomial
x^12 + x^6 + x^4 + x + 1 (0x1053) and alpha = x. The generator is
g(x) = (x - alpha^1)(x - alpha^2) .. (x - alpha^2t). The message is the 32,960
modulated bits and 4 zero bits, which make k = 2,747 symbols of 12 bits, MSB
first. The first symbol is the highest-degree coefficient. The codeword is the
message followed by the 2t parity symbols of m(x) x^2t mod g(x), highest degree
first.

2t is ``rs_parity`` of the sector's parameter set. It must be even and at most
64. An odd value or a value above 64 is used as min(rs_parity with bit 0
cleared, 64). The commit applies this rule, so the active copy and every unit
of the datapath hold the legal value, while the shadow reads back the value
you wrote. With 2t = 0 the codeword is the message.

In ``reedsolo`` this is ``RSCodec(nsym=2t, c_exp=12, prim=0x1053, fcr=1,
generator=2)``. In ``galois`` it is ``ReedSolomon(k + 2t, k,
field=GF(2**12, irreducible_poly=0x1053), c=1)`` used shortened.

LDPC code
~~~~~~~~~

The LDPC code has length 35,328 and dimension 33,792, with 6 block rows and
138 block columns of 256-bit circulants. The circulant with shift s maps x to
(P^s x)[r] = x[(r + s) mod 256]. The shifts, layer schedule, parity inverse and
pair offsets are the constants of the generated code package
(``jh_code_main_pkg``).

The info field is 33,792 bits. It holds the RS codeword bits, 12 per symbol and
MSB first, and then a pad in which info bit k, for k >= 12 (2,747 + 2t), is
k mod 2. Info block column j holds info bits 256j .. 256j + 255, with bit r of
the block equal to info bit 256j + r. The codeword is the 33,792 info bits
followed by 1,536 parity bits in block columns 132 to 137, where bit r of
parity block i is parity bit 256i + r. Every written codeword c satisfies
H c = 0.

Parity placement
~~~~~~~~~~~~~~~~

The written codeword is 138 groups of 256 bits. In groups 0 to 77 the first six
entries of ``PAIR_OFFSET`` each hold a parity pair, and in groups 78 to 137 the
first five do. A pair occupies the bit at its offset and the next one. Pair j,
numbered in written order, carries codeword parity bits 2j and 2j + 1 in that
order. Info bits fill the remaining positions in order. There are 768 pairs.

Framing
~~~~~~~

One sector on ``nrz_o`` is, in order:

#. the preamble, ``preamble_bits`` bits of the 2T pattern 1, 1, 0, 0, 1, 1, ..
#. the primary mark, ``mark_len`` bits of ``mark_primary``, bit mark_len-1
   first,
#. written codeword bits 0 .. secondary_offset-1,
#. the secondary mark, ``mark_len`` bits of ``mark_secondary`` in the same
   order (with ``secondary_offset`` = 35,328 it follows the last codeword bit,
   and above 35,328 it is not written),
#. written codeword bits secondary_offset .. 35,327,
#. the postamble, ``postamble_bits`` bits of the 2T pattern, starting at
   1, 1, 0, 0.

If the write gate is still high after the postamble, the 2T pattern continues
in phase until the gate falls. There is no precoding.

The first preamble bit is ``nrz_o[0]`` of the cycle in which
``nrz_enable_o`` rises, which is T_WRITE = 2 clocks after the cycle in which
the write gate rise is taken. ``nrz_enable_o`` falls 2 clocks after the cycle
in which the write gate is first seen low, and ``nrz_o`` is 0 while
``nrz_enable_o`` is low. A soft reset drops ``nrz_enable_o`` sooner, as given
under Clock and reset.

Split sectors
~~~~~~~~~~~~~

A descriptor with ``split`` = 1 describes a sector that a servo wedge cuts into
two fragments, each with its own gate pulse. The first fragment is written as
above but ends after written codeword bit split_bit-1 (marks are not counted),
and the 2T pattern follows until the gate falls. The phase of that pattern
after the last codeword bit is not specified. If the first gate falls before
bit split_bit-1 has been written, the sector is aborted at that fall, as given
under Write packets, and the next rise of the gate starts a new sector. The
write gate must stay low for at least 2 clocks between the fragments, or the
second fragment can underrun.
The second fragment starts at the next rise of the same gate with
``split_preamble_bits`` bits of 2T preamble, the primary mark, and written
codeword bits split_bit onwards. The secondary mark stays at its own offset in
whichever fragment holds it, and the postamble ends the second fragment.
split_bit must lie in 1 .. 35,327.

On the read side the first fall of the gate after the first fragment starts
ends that fragment, and the next rise of the read gate starts the second
fragment of the same sector, with the same tag, descriptor, slot and entry. A
missed mark is placed back only within its own fragment, and a fragment in
which no mark is found has all its bits erased (sample, read count and hard bit
0, so the SISO gives them L_s = 0). The two fragments are decoded
as one codeword, every written bit at its own frame position, and the sector
is clean only when both fragments find their primary marks and the joined
decisions satisfy every check. It is ``SC_SYNC_MISSED`` only when neither
fragment finds a mark.

The read gate must stay low for at least 32 clocks between the two
fragments. The second fragment's preamble is used for a new zero-phase start
and acquisition, and its timing loop starts from zero phase with the frequency
of the first fragment (see ``doc/front_end.rst``). The equalizer loops carry
over from the first fragment.

Descriptors and gates
---------------------

Descriptor
~~~~~~~~~~

The formatter pushes descriptors through ``desc_valid_i``/``desc_ready_o``.
A descriptor transfers in a cycle in which both are high.

.. list-table:: ``jh_desc_t`` (70 bits)
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 69
     - 0 read, 1 write
   * - ``lba``
     - 68:21
     - Logical block address
   * - ``pset``
     - 20:19
     - Parameter set for the sector
   * - ``combine``
     - 18
     - Read only. Combine with the held read of a failed sector
   * - ``extended``
     - 17
     - Read only. Extended-iteration mode
   * - ``split``
     - 16
     - The sector is written or read as two fragments
   * - ``split_bit``
     - 15:0
     - First written codeword bit of the second fragment

Sequence tags
~~~~~~~~~~~~~

The block gives each accepted descriptor the next 8-bit tag. Tags start at 0
after a hardware reset and after each rearm, and wrap from 255 to 0. The tag
appears on the read stream, in the status record and in the status to the
formatter. Reads and writes share the tag sequence.

Descriptor FIFO and gate pairing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor FIFO holds 8 descriptors, counting every accepted descriptor
whose gate has not yet risen. ``desc_ready_o`` is high when fewer than 8 are
held, the block is armed, no flush is in progress and the block is out of
reset. It does not depend on ``desc_i``, and the 8 can be of either op.

A gate rise is taken in a cycle in which the gate is high and was low in the
previous cycle. It pairs with the oldest queued descriptor of its own op, even
if a descriptor of the other op is older. A descriptor accepted in cycle c can
pair with a gate rise taken in cycle c+1 or later. The second fragment of a
split sector does not take a descriptor and is never a gate error.

A gate rise that would take a descriptor is a gate error when any of these
holds:

* no descriptor of its op is queued,
* its op is disabled (``CTRL.READ_ENABLE`` or ``CTRL.WRITE_ENABLE`` is 0),
* the other gate is high or rises in the same cycle,
* ``servo_gate_i`` is high,
* it is a read gate and 16 read sectors are already in flight (gate risen and
  status record not yet transferred).

A gate error raises ``EV_GATE_ERROR`` and the gate is ignored. Because gates
carry no identity, the block then disarms. While it is disarmed (after a gate
error or a soft reset) it ignores every gate without raising further errors,
holds ``desc_ready_o`` low, and discards every queued descriptor, reporting
their tags in ``FLUSH_RANGE``. Sectors already started run to completion after
a gate error. You re-arm the block by writing ``CTRL.REARM`` with the
formatter stopped. The rearm is judged in its access phase and is taken only
while ``STATUS.ARMED`` = 0 and ``STATUS.FLUSHING`` = 0, and it restarts the
tags at 0. ``STATUS.FLUSHING`` still reads 1 in the clock of ``EV_FLUSHED``, so
a rearm whose access phase falls in that clock is ignored.

Write packets
~~~~~~~~~~~~~

Each accepted write descriptor consumes exactly one packet on the write
stream, in descriptor order, whether its sector is written, underruns, is
rejected or is discarded. A packet is the beats up to and including the beat
with TLAST. ``s_wr_tuser_i`` must equal LBA[15:0] of the descriptor on every
beat. A mismatch on any beat, or TLAST on any beat other than beat 511, makes
the packet a write error. The packet is consumed and discarded, and the
descriptor's sector is not written. Its gate still pairs with the descriptor,
and the 2T pattern is written for the whole gate.

``s_wr_tready_o`` is low while no accepted write descriptor is owed a packet,
while both write buffers hold sectors not yet written, in reset and in the
soft reset pulse cycle. It is high while a packet is being discarded. The
packets of descriptors discarded by a gate error or a soft reset are discarded
in the same way, the rest of a packet in progress included, and the write
buffers that held their sectors are freed.

A write sector is ready once its packet has been received and encoded, which
is at most T_READY = 2,048 clocks after the cycle in which its TLAST beat
transfers. A write gate rise taken before the TLAST transfer always
underruns, and one taken T_READY or more clocks after it never does. Between
the two the outcome is not specified, so a test that needs a known result
must keep out of that interval. On an underrun the 2T postamble pattern is
written for the whole gate, the result is ``SC_UNDERRUN`` and the packet is
discarded when it arrives.

A write result goes to the formatter once per write descriptor whose gate
rose, in the cycle after ``nrz_enable_o`` falls at the end of the sector's last
gate. It is ``SC_UNDERRUN`` for an underrun. Otherwise it is ``SC_ABORTED`` when
the last gate is high for fewer than ceil(B / L) clocks, counting the clock of
its rise, where B is the number of bits that gate writes (preamble, marks,
codeword bits and postamble), and ``SC_WRITTEN`` when it is high for at least
that many. The first gate of a split sector ends at the split when it is high
for at least ceil(B1 / L) clocks, where B1 is the number of bits up to and
including codeword bit split_bit-1 (preamble, primary mark, the secondary mark
when ``secondary_offset`` < split_bit, and split_bit codeword bits). A first
gate that is high for fewer clocks ends the sector with ``SC_ABORTED``, given
in the cycle after ``nrz_enable_o`` falls at the end of that gate. Its buffer
is freed and its packet counts as consumed, and the next write gate rise takes
the next write descriptor, or is a gate error when none is queued.

A ``SC_WRITE_ERROR`` result is given as soon as the packet is found bad, which
can be before the gate rises. A write whose packet is found bad before its gate
rises gets ``SC_WRITE_ERROR`` alone. One whose gate rises first gets its gate's
result alone (``SC_UNDERRUN`` for a rise before the TLAST transfer), because
the packet of an underrun is discarded unchecked. Write sectors have no status record on the
status stream.

Read stream and status record
-----------------------------

Every read sector leaves on the read stream as exactly 512 beats with TUSER
equal to its tag and TLAST on beat 511, even when its data is zero. Sectors
leave in tag order. A sector that is not stored, whose marks were not found,
that was aborted or flushed has zero data. Any other sector leaves with its
data as decoded, corrected or not.

Each read sector has exactly one status record on the status stream, in the
same order. The two streams are flow-controlled independently, so the record
of a sector can transfer before, with or after its data beats. Your checker
must pair records and packets by order, not by time.

.. list-table:: ``jh_status_t`` in ``m_st_tdata_o[100:0]``
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``timing_lost``
     - 100
     - The timing loop judged the read out of lock
   * - ``tag``
     - 99:92
     - Sequence tag
   * - ``lba``
     - 91:44
     - LBA from the descriptor
   * - ``pset``
     - 43:42
     - Parameter set the sector used
   * - ``code``
     - 41:38
     - Completion code (``jh_code_e``)
   * - ``cause``
     - 37:36
     - For ``SC_FAILED``: 1 RS uncorrectable, 2 CRC mismatch, 3 CRC
       mismatch of the LBA kind (see the RS decoder document), otherwise 0
   * - ``exit_reason``
     - 35:34
     - 0 clean (no iteration), 1 converged, 2 stalled, 3 stopped early
   * - ``budget_hit``
     - 33
     - The sector stopped because its iteration count reached its budget
   * - ``secondary_sync``
     - 32
     - A primary mark was missed and the secondary mark placed the data
   * - ``asperity``
     - 31
     - A thermal asperity flagged at least one sample of the sector
   * - ``memory_corrected``
     - 30
     - A SECDED single error was corrected in a word read for the sector:
       a sample slot word, a hard path word, an LLR context word or a
       decision entry word, on any pass
   * - ``reads``
     - 29:28
     - Number of reads combined, minus one
   * - ``iterations``
     - 27:24
     - Decoder passes run (0 for a clean sector)
   * - ``rs_errors``
     - 23:18
     - Errors that the RS decode located outside its erasures
   * - ``rs_erasures``
     - 17:11
     - Erasures that the RS decode used
   * - ``unsatisfied``
     - 10:0
     - Unsatisfied checks at loop exit, saturating at 2,047

``exit_reason`` is 0 and ``iterations`` is 0 for a sector that did not enter
the loop. The RS decoder document gives ``cause``, ``rs_errors`` and
``rs_erasures`` for every case. The LBA enters the sector only through the CRC
preset, LBA[31:0] ^ {LBA[47:32], 16'h0000}, so a read of another sector fails
the CRC check only when the two presets differ. LBAs that differ by
{X, X, 16'h0000} share a preset, and a read of one as the other gives
``SC_OK`` with the other's data. A read whose preset differs is reported with
``cause`` = 3 when the written and expected LBAs differ in bits 15 to 0 only,
and with ``cause`` = 2 when they differ in any of bits 47 to 16.

``secondary_sync`` and ``asperity`` are reported for every sector that was
given a slot at its gate rise, whatever its code, so an ``SC_ABORTED`` or
``SC_SYNC_MISSED`` sector carries them too. ``secondary_sync`` is 1 when the sync result of at least one
fragment was ``found_secondary``, which in a split sector can be either
fragment. ``asperity`` is 1 when the asperity detector flagged at least one
equalized block of either fragment. A sector that was not stored
(``SC_OVERRUN``) reports both as 0.

``timing_lost`` is 1 when the timing loop judged the read out of lock in
either fragment, because its frequency sat at the programmed limit or its
timing error passed the programmed threshold. Like the flags above it is reported whatever
the code, and it is 0 for a sector that was not stored. A read that lost lock
usually fails, and the hardware keeps its samples out of the combining sum
(see Retrying a failed read).

.. list-table:: Completion codes (``jh_code_e``)
   :header-rows: 1
   :widths: 26 8 66

   * - Code
     - Value
     - Meaning
   * - ``SC_OK``
     - 0
     - Read decoded and checked
   * - ``SC_FAILED``
     - 1
     - Read not decoded, the RS or the CRC check failed
   * - ``SC_OVERRUN``
     - 2
     - Read not stored, no slot or entry free at its gate rise
   * - ``SC_SYNC_MISSED``
     - 3
     - Neither mark found
   * - ``SC_ABORTED``
     - 4
     - Gate fell before the last codeword bit
   * - ``SC_FLUSHED``
     - 5
     - Packet closed by a soft reset
   * - ``SC_MEM_ERROR``
     - 6
     - SECDED double error in the sector's decision entry
   * - ``SC_WRITTEN``
     - 8
     - Write completed
   * - ``SC_UNDERRUN``
     - 9
     - Write data not ready at the gate rise
   * - ``SC_WRITE_ERROR``
     - 10
     - Write packet tag mismatch or wrong length

Status to the formatter
~~~~~~~~~~~~~~~~~~~~~~~

``fmt_status_valid_o`` pulses for one clock with one result per descriptor
whose gate rose. There is no back-pressure. A read result is given within 2
clocks after the sector's TLAST beat transfers, and a write result as stated
under Write packets. Descriptors discarded by a gate error or a soft reset
have no result.

.. list-table:: ``jh_fmt_status_t`` (15 bits)
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``timing_lost``
     - 14
     - For a read, the ``timing_lost`` flag of its status record. 0 for a write
   * - ``tag``
     - 13:6
     - Sequence tag
   * - ``op``
     - 5
     - 0 read, 1 write
   * - ``code``
     - 4:1
     - Completion code
   * - ``held``
     - 0
     - The failed read's samples are held for combining

Parameter sets
--------------

There are four parameter sets. Each has a shadow copy, which firmware writes,
and an active copy, which the datapath uses. Writing 1 to bit s of ``COMMIT``
requests a commit of set s. The commit waits until no sector in flight uses set
s, then copies the whole shadow to the active copy in one clock and raises
``EV_COMMIT_DONE``. A sector therefore sees one set from start to finish.

The descriptor names the set. A read sector uses the active values at its gate
rise and holds the set from then through the clock of its formatter result. A
write sector holds its set from the acceptance of its descriptor through the
clock of its formatter result. A soft reset releases every set at its pulse. A
commit between a descriptor's acceptance and its read
gate is allowed, and the sector uses the new values.

A combining retry may name another set, but if its target or FIR initial taps
differ in value from those of the held read, it is decoded alone.

Registers
---------

The registers sit on APB4 with 32-bit data and 12-bit byte addresses. Every
register is one word and word aligned. ``pready_o`` is high whenever the block
is out of reset, so every access takes two cycles. Read data and
``pslverr_o`` are driven in the access phase from the register values of that
cycle, and writes take effect at the end of the access phase. Byte lanes with
``pstrb_i`` low keep their value, and a 1 written to a W1 or W1C bit counts
only when the strobe of its byte lane is set. ``pprot_i`` is ignored.

``pslverr_o`` is 1 for an address that is not mapped, for an address with
bits 1:0 not zero and for a write to a read-only register. An access with an
error changes nothing, and a read with an error returns 0. Unused bits read
as 0.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x000
     - ``ID``
     - RO
     - Block identity and build
   * - 0x004
     - ``CTRL``
     - RW
     - Enables and commands
   * - 0x008
     - ``STATUS``
     - RO
     - Block state
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - Pending events, one bit per event
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables, one bit per event
   * - 0x014
     - ``FLUSH_RANGE``
     - RO, W1C
     - Tags discarded by the last gate error or soft reset
   * - 0x018
     - ``COMMIT``
     - RW
     - Commit requests and pending commits
   * - 0x020
     - ``STAT_READS``
     - RC
     - Count of ``EV_READ_DONE``
   * - 0x024
     - ``STAT_FAILED``
     - RC
     - Count of ``EV_READ_FAILED``
   * - 0x028
     - ``STAT_CORRECTED``
     - RC
     - Sum of ``rs_errors`` over transferred status records
   * - 0x02C
     - ``STAT_OVERRUNS``
     - RC
     - Count of ``EV_OVERRUN``
   * - 0x030
     - ``STAT_SECDED_SINGLE``
     - RC
     - Count of ``EV_SECDED_SINGLE``
   * - 0x034
     - ``STAT_SECDED_DOUBLE``
     - RC
     - Count of ``EV_SECDED_DOUBLE``
   * - 0x038
     - ``STAT_ITERATIONS``
     - RC
     - Sum of ``iterations`` over transferred status records
   * - 0x03C
     - ``STAT_TIMING_LOST``
     - RC
     - Count of ``EV_TIMING_LOST``
   * - 0x200 + 0x80 s
     - ``PSET_SHADOW[s]``
     - RW
     - Shadow of parameter set s (s = 0 .. 3), words 0 .. 18
   * - 0x400 + 0x80 s
     - ``PSET_ACTIVE[s]``
     - RO
     - Active copy of parameter set s, words 0 .. 18

Access RC means the register reads normally and any write (with at least one
strobe set) clears it to 0. Every other address, including words 19 to 31 of
each parameter-set window, is unmapped.

ID (0x000)
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 31:16
     - ``MAGIC``
     - 0x4A48
   * - 15:8
     - ``VERSION``
     - 0x01
   * - 1:0
     - ``BUILD``
     - 0 large, 1 small, 2 proof

CTRL (0x004)
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 10 10 54

   * - Bit
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``READ_ENABLE``
     - RW
     - 0
     - Read gates are allowed
   * - 1
     - ``WRITE_ENABLE``
     - RW
     - 0
     - Write gates are allowed
   * - 2
     - ``SOFT_RESET``
     - W1
     - 0
     - Start a datapath soft reset, ignored while ``STATUS.FLUSHING`` = 1
   * - 3
     - ``REARM``
     - W1
     - 0
     - Re-arm, taken only while disarmed and not flushing
   * - 4
     - ``RELEASE_HELD``
     - W1
     - 0
     - Release the slot held for combining

W1 bits read as 0. A 1 written to a W1 bit gives a one-clock command pulse in
the cycle after the access phase. If ``SOFT_RESET`` and ``REARM`` are written
together, the rearm is ignored.

STATUS (0x008)
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Bit
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - At least one sector in flight holds a parameter set
   * - 1
     - ``ARMED``
     - Gates and descriptors are accepted. Set by hardware reset and by a
       taken rearm, cleared by a gate error and by a soft reset
   * - 2
     - ``HELD``
     - A slot is held for combining
   * - 3
     - ``FLUSHING``
     - A soft reset is in progress, from its pulse until ``EV_FLUSHED``

IRQ_STATUS (0x00C) and IRQ_ENABLE (0x010)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bit i of both registers belongs to event i of the table below. An event sets
its ``IRQ_STATUS`` bit, and writing 1 clears it. ``irq_o`` is high while any bit
is set in both registers. It is driven from a flip-flop that changes at the
same clock edge as the registers. Both reset to 0, and bits 31:17 are unused.
Bit 15 is set only by the commit logic of the registers.

.. list-table:: Events (``jh_event_e``)
   :header-rows: 1
   :widths: 6 22 72

   * - Bit
     - Event
     - Raised
   * - 0
     - ``EV_READ_DONE``
     - Once per read status record
   * - 1
     - ``EV_READ_FAILED``
     - Once per read status record whose code is not ``SC_OK`` or
       ``SC_FLUSHED``
   * - 2
     - ``EV_OVERRUN``
     - Once per read status record with ``SC_OVERRUN``
   * - 3
     - ``EV_SYNC_MISSED``
     - Once per read status record with ``SC_SYNC_MISSED``
   * - 4
     - ``EV_ASPERITY``
     - Once per read status record with ``asperity`` = 1
   * - 5
     - ``EV_WRITE_DONE``
     - Once per write result ``SC_WRITTEN``
   * - 6
     - ``EV_UNDERRUN``
     - Once per write result ``SC_UNDERRUN``
   * - 7
     - ``EV_WRITE_ERROR``
     - Once per write result ``SC_WRITE_ERROR`` or ``SC_ABORTED``
   * - 8
     - ``EV_FLUSHED``
     - When a soft reset completes
   * - 9
     - ``EV_SECDED_SINGLE``
     - In each clock with at least one corrected single error
   * - 10
     - ``EV_SECDED_DOUBLE``
     - In each clock with at least one double error
   * - 11
     - ``EV_GATE_ERROR``
     - Once per gate error
   * - 12
     - ``EV_FORCED_STOP``
     - Once per read status record with ``exit_reason`` = 3
   * - 13
     - ``EV_STALLED``
     - Once per read status record with ``exit_reason`` = 2
   * - 14
     - ``EV_CORRECTED``
     - Once per read status record with ``SC_OK`` and ``rs_errors`` > 0
   * - 15
     - ``EV_COMMIT_DONE``
     - When a commit copies a shadow set
   * - 16
     - ``EV_TIMING_LOST``
     - Once per read status record with ``timing_lost`` = 1

A per-record event is raised once for its record, no later than the clock in
which the record transfers. Each event has one source, so two events of the
same kind never fall in one clock, except events 9 and 10, which count clocks.

FLUSH_RANGE (0x014)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 12 10 70

   * - Bits
     - Field
     - Access
     - Meaning
   * - 7:0
     - ``FIRST``
     - RO
     - Oldest discarded tag
   * - 15:8
     - ``LAST``
     - RO
     - Newest discarded tag
   * - 31
     - ``VALID``
     - W1C
     - A range has been reported since ``VALID`` was last cleared

A report sets ``VALID`` and overwrites ``FIRST`` and ``LAST``. It can be read
from the third clock after the gate-error rise or the soft reset pulse, two
clocks after ``EV_GATE_ERROR``. After a gate
error the range covers the queued descriptors. After a soft reset ``FIRST`` is
the oldest tag that the soft reset discards and ``LAST`` is the newest accepted
tag. A read whose TLAST transfers in the pulse clock or before keeps its record
and formatter result and is not discarded, even though its formatter result
comes after the pulse clock, and neither is the sector whose packet is closed. Every tag from ``FIRST`` to
``LAST``, modulo 256, that never produces a status record or a formatter
result was discarded. Nothing is reported when no tag was discarded. Writes to
bits other than ``VALID`` are ignored.

COMMIT (0x018)
~~~~~~~~~~~~~~

Writing 1 to bit s (s = 0 .. 3) requests a commit of set s. Reading returns the
pending requests in bits 3:0. Writing 0 to a bit has no effect, and a request
for a set that is already pending has no further effect.

A request is pending from the clock after its access phase. The set is copied
at the end of the first clock in which it is pending and not busy, and
``EV_COMMIT_DONE`` is raised at the same edge. A read of ``COMMIT`` or of the
active words in that clock still returns the old values.

Statistics
~~~~~~~~~~

The eight counters are 32 bits wide, reset to 0 and saturate at 0xFFFFFFFF.
A write clears a counter. If a counter is cleared and incremented in the same
clock, it takes the increment alone.

Parameter-set words
~~~~~~~~~~~~~~~~~~~

Each set window holds 19 words. Word w sits at offset 4w from the window base.
Bits that the table does not list read as 0 and ignore writes, and signed
fields are two's complement. The reset value is the same for all four sets, in
both the shadow and the active copy.

.. list-table::
   :header-rows: 1
   :widths: 8 10 28 12 42

   * - Word
     - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - 11:0
     - ``preamble_bits``
     - 320
     - Preamble length in bits
   * - 0
     - 23:16
     - ``split_preamble_bits``
     - 64
     - Preamble length of a second fragment
   * - 0
     - 31:24
     - ``postamble_bits``
     - 32
     - Postamble length
   * - 1
     - 23:0
     - ``mark_primary``
     - 0x00F791
     - Primary mark, low ``mark_len`` bits used
   * - 1
     - 28:24
     - ``mark_len``
     - 16
     - Mark length, 8 .. 24
   * - 2
     - 23:0
     - ``mark_secondary``
     - 0x00F748
     - Secondary mark
   * - 2
     - 26:24
     - ``mark_tolerance``
     - 2
     - Mark bit errors tolerated
   * - 3
     - 15:0
     - ``secondary_offset``
     - 17,664
     - Written codeword bit before which the secondary mark sits
   * - 3
     - 27:16
     - ``search_window``
     - 64
     - Sync search window in bits
   * - 4
     - 6:0, 14:8, 22:16, 30:24
     - ``target[0..3]``
     - 16, 32, 16, 0
     - Equalizer target taps 0 to 3, signed
   * - 5
     - 6:0
     - ``target[4]``
     - 0
     - Target tap 4, signed
   * - 5
     - 11:8
     - ``lms_shift``
     - 3
     - LMS step shift
   * - 5
     - 15:12
     - ``gain_shift``
     - 6
     - Gain loop shift
   * - 5
     - 19:16
     - ``baseline_shift``
     - 6
     - Baseline loop shift
   * - 5
     - 22:20
     - ``plant_delay``
     - 4
     - Loop delay of the timing plant model, in clocks
   * - 5
     - 29:24
     - ``ta_threshold``
     - 24
     - Thermal-asperity threshold on the block mean, in ADC steps
   * - 6
     - 7:0
     - ``ta_hold``
     - 64
     - Blocks flagged and held after the last block of an asperity burst
   * - 6
     - 11:8
     - ``timing_kp_acq``
     - 2
     - Proportional shift, acquisition
   * - 6
     - 15:12
     - ``timing_ki_acq``
     - 7
     - Integral shift, acquisition
   * - 6
     - 19:16
     - ``timing_kp_track``
     - 4
     - Proportional shift, tracking
   * - 6
     - 23:20
     - ``timing_ki_track``
     - 9
     - Integral shift, tracking
   * - 6
     - 25:24
     - ``ta_run``
     - 2
     - Blocks in a row over ``ta_threshold`` that start an asperity burst,
       1 to 3, where 0 acts as 1
   * - 7
     - 3:0
     - ``vit_a``
     - 0
     - Viterbi whitening a, signed
   * - 7
     - 7:4
     - ``vit_b``
     - 0
     - Viterbi whitening b, signed
   * - 7
     - 15:12
     - ``long_filter_off``
     - 8
     - Iteration from which long event filters are off
   * - 7
     - 18:16
     - ``min_sum_offset``
     - 1
     - Offset of the min-sum correction
   * - 7
     - 23:20
     - ``max_iterations``
     - 12
     - Iteration budget M
   * - 7
     - 27:24
     - ``stall_iterations``
     - 3
     - Iterations with an unchanged unsatisfied set before a stall, 0 turns
       stall detection off
   * - 8
     - 7:0
     - ``event_enable``
     - 0xFF
     - Error-event filter enables
   * - 8
     - 14:8
     - ``rs_parity``
     - 40
     - RS parity symbols 2t. The active copy holds min(value with bit 0
       cleared, 64), and the shadow holds the written value
   * - 8
     - 17:16
     - ``erase_policy``
     - 3
     - 0 off, 1 checks, 2 asperity, 3 both
   * - 8
     - 30:24
     - ``erase_cap``
     - 24
     - Largest erasure count given to RS
   * - 9
     - 4i+3:4i
     - ``event_bias[i]``
     - 0
     - Bias of event filter i (i = 0 .. 7)
   * - 10 + j
     - 9:0
     - ``fir_init[2j]``
     - see below
     - FIR initial tap 2j, signed
   * - 10 + j
     - 25:16
     - ``fir_init[2j+1]``
     - see below
     - FIR initial tap 2j + 1, signed
   * - 18
     - 11:0
     - ``timing_freq_limit``
     - 512
     - Limit of the timing loop's frequency register, in 1/256 PI step a clock
   * - 18
     - 23:16
     - ``timing_lock_threshold``
     - 128
     - Lock monitor threshold on the mean timing error of eight bits, in 1/8 PI step
   * - 18
     - 27:24
     - ``timing_lock_window``
     - 8
     - Lock monitor averaging window, as a power of two of errors of eight bits

Words 10 to 17 hold the 16 FIR taps (j = 0 .. 7). The reset value is 128 for
tap 7 and 0 for every other tap. The meaning of each field beyond its width is
in the front end, detector and decoder specifications.

Iteration schedule and flow control
-----------------------------------

Normal flow
~~~~~~~~~~~

A read gate rise takes the lowest-numbered free sample slot and the
lowest-numbered free decision entry. If either pool is empty, the sector is
not stored and leaves in order with ``SC_OVERRUN`` and zero data. When the
whole codeword has arrived and the Viterbi decisions satisfy every check, the
sector is clean. It frees its slot at once and goes to RS decoding with zero
iterations. Otherwise it joins the iteration loop. A sector keeps its slot and
entry until it has arrived, even when the next read gate rises first, because
its last Viterbi decisions reach the buffer up to 78 (75) clocks after its
last sample, or a few clocks more when its window opens right after the
previous stream (doc/detector.rst, Reads at full rate).

The two oldest sectors that have arrived and not yet left the loop are the
active pair, and each holds an LLR context. The SISO works on one while the
decoder works on the other, and they swap at each phase boundary. With one
active sector the passes alternate. An outer iteration is one SISO pass
followed by one decoder pass, and ``iterations`` counts decoder passes. Every
pass is padded to a fixed length and the scheduler decides only at phase
boundaries, so iteration counts do not depend on how fast a pass really
runs. The scheduler specification gives the phase timeline to the clock, and
a model that follows it reproduces every iteration count and exit reason.

.. list-table:: Scheduling constants
   :header-rows: 1
   :widths: 22 12 12 54

   * - Constant
     - Large
     - Small
     - Meaning
   * - ``SISO_CLOCKS``
     - 1,150
     - 2,300
     - Padded SISO pass
   * - ``DEC_CLOCKS``
     - 660
     - 1,320
     - Padded decoder pass, decision write included
   * - ``GATE_CLOCKS``
     - 4,480
     - 8,960
     - Shortest time from one read gate rise to the next
   * - ``DRAIN_CLOCKS``
     - 960
     - 960
     - Time the RS decoder needs to release a decision entry
   * - ``ITER_SPAN``
     - 2,304
     - 4,604
     - 2 (``SISO_CLOCKS`` + 2), the longest time between two iteration ends
   * - ``SLOT_STOP_AGE``
     - 2,168
     - 4,348
     - ``GATE_CLOCKS`` - ``ITER_SPAN`` - 8
   * - ``ENTRY_STOP_AGE``
     - 1,208
     - 3,388
     - ``SLOT_STOP_AGE`` - ``DRAIN_CLOCKS``
   * - ``ALONE_SLOT_STOP_AGE``
     - 2,658
     - 5,328
     - ``GATE_CLOCKS`` - (``SISO_CLOCKS`` + 2) - (``DEC_CLOCKS`` + 2) - 8
   * - ``ALONE_ENTRY_STOP_AGE``
     - 1,698
     - 4,368
     - ``ALONE_SLOT_STOP_AGE`` - ``DRAIN_CLOCKS``

``GATE_CLOCKS`` is the codeword time plus 64 (128) clocks for the shortest
preamble, marks and postamble a parameter set may program. The formatter must
never raise a read gate sooner than ``GATE_CLOCKS`` after the previous read
gate rise.

Leaving the loop
~~~~~~~~~~~~~~~~

At the end of each decoder pass the sector's iteration count n is incremented
and the first matching rule applies:

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Rule
     - Condition
     - Result
   * - converged
     - Every check is satisfied
     - ``exit_reason`` = 1
   * - stalled
     - The unsatisfied-check set has not changed for ``stall_iterations``
       passes
     - ``exit_reason`` = 2, ``EV_STALLED``
   * - budget
     - n is at least the budget B
     - ``exit_reason`` = 3, ``budget_hit`` = 1
   * - forced stop
     - See Forced stop below
     - ``exit_reason`` = 3, ``EV_FORCED_STOP``
   * - none
     - Otherwise
     - The sector stays in the loop

A sector that leaves frees its slot and its LLR context. Its entry holds the
decisions until the RS decoder releases them in tag order.

Iteration budget
~~~~~~~~~~~~~~~~

With M = ``max_iterations`` of the sector's set (M = 0 is taken as 1), the
budget B is:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - B
   * - ``extended`` = 1 and the sector is the only read sector in flight
     - 15
   * - Any other sector, older or younger in the active pair
     - M

Forced stop
~~~~~~~~~~~

A forced stop keeps a slot or an entry free for the next read gate, which can
rise ``GATE_CLOCKS`` after the latest one. Only the older sector of the active
pair is ever forced to stop. At the end of each of its decoder passes, at clock
c, let age = c - r, where r is the clock of the latest read gate rise
(saturating at 32,767, and starting there after a reset or a soft reset). The
sector stops if either of these holds, with the free counts taken before the
pass end frees anything:

* no slot is free and age > ``SLOT_STOP_AGE``, so one more iteration would end
  after the next possible gate,
* no entry is free and age > ``ENTRY_STOP_AGE``, which leaves
  ``DRAIN_CLOCKS`` for the RS decoder to release the stopped sector's entry
  before that gate.

From n = 8 on, ``ALONE_SLOT_STOP_AGE`` and ``ALONE_ENTRY_STOP_AGE`` take the
place of the two ages, because the last iteration of such a sector runs its
decoder pass alone. The scheduler also runs the older sector's decoder pass
alone, holding the younger sector's SISO pass, when only that brings the older
sector to its budget before the pools run out. The scheduler document gives
both rules exactly.

A shortage that clears before the pass end (a clean arrival, a leaving sector
or the RS decoder freeing an entry) cancels the stop. The entry rule assumes
that the read stream is not back-pressured. Under back-pressure an overrun can
still happen, and it is reported as one.

Ordering
~~~~~~~~

Sectors complete in tag order on the read stream and the status stream.
Between resets every read sector whose gate rise was taken leaves exactly
once, with 512 beats and one status record, except for those discarded by a
soft reset. Read back-pressure fills entries behind the stream. Sectors in the
loop keep iterating, and new sectors meet the overrun rule above.

Combining
~~~~~~~~~

When a read with ``combine`` = 1 fails, its slot is held for combining instead
of being freed. Its formatter result has ``held`` = 1 only when the slot is
still held in the clock of that result, so a ``RELEASE_HELD`` that frees it
earlier gives ``held`` = 0. At most one slot is held. A later read with
``combine`` = 1 lands in a free slot like any read, and once its data origin is known it is merged into the held slot, and the
combined sector is decoded with ``reads`` one higher. The SISO weights each
error event's energy and bias terms by the read counts of the bits the event
covers, and leaves filter taps and prior costs unscaled. The held slot is
released by RS success of a combined read, by the fourth read, by a merged
retry that lost lock, by a combining read of another sector, by
``CTRL.RELEASE_HELD``, by a soft reset or by a hardware reset. If a slot is
already held when another combining read fails, the new slot is freed.

The hold starts in the clock the failed read leaves the loop, if no slot is
held then, and the read's RS result keeps the slot or frees it. A read that
is not merged and arrives clean gives its slot back at its arrival, so it is
never held, even if its RS decode then fails. A merged read that arrives clean
leaves the held slot waiting for its RS result like any combined read.

The RS result alone decides whether a slot is held or released, because the
slot is given back before the CRC is checked. A read whose RS decode succeeds
but whose CRC then fails (``SC_FAILED``, cause 2) frees its slot and gives
``held`` = 0, whether it is a first read or a combined one.
The reset ``erase_cap`` of 24 leaves RS 16 check symbols beyond the erasures,
so that an erasure decode seldom ends on a wrong codeword and frees a held slot
that the CRC would have rejected.

The merge adds each retry sample to the held sample of the same written bit,
and each bit keeps its read count. A sample outside the frame, past the end of
the retry's samples or with an asperity flag is skipped, so a retry that is
aborted or misses its primary mark adds only the samples it placed. A held bit
with an asperity flag takes the retry's clean sample instead, with a read
count of 1 and the flag cleared. Every bit can hold the samples of all four
reads, so the fourth read adds to each bit that it placed. A ``RELEASE_HELD``
that comes after the merge has finished takes effect when the combined sector
leaves the loop, and that sector is still decoded combined.

A combining read joins the held slot only if, at its gate rise, the held
read's formatter result has been given with ``held`` = 1, the slot is still
held with fewer than four reads, no other combining read is being merged or
decoded until its formatter result, and its LBA, target and FIR initial taps
equal in value those of the held read. The held read's values are taken when
its formatter result is given, so a commit to its set after that result counts
as a difference. A combining read of the same LBA that meets a held slot and
cannot join it is decoded alone and is never held. A combining read of another
LBA that meets the held slot with no combining read being merged or decoded
releases it by the path of ``CTRL.RELEASE_HELD``, the request given one clock
after its gate rise. That read keeps ``combine`` = 1 and is a first read,
decoded from its own samples with ``reads`` = 0 and held if it fails. A
combining read of another LBA whose gate rises while a combining read is being
merged or decoded is decoded alone and is never held. Any other combining
read, including one whose gate rises before the held read's result, is decoded
alone and is held if it fails while no slot is held. A read with
``combine`` = 0 never joins or releases the held slot.
A read with ``split`` = 1 combines like any other. Each fragment of a split
retry is merged at its own origin, so the bits before ``split_bit`` come from
its first fragment and the rest from its second, and a fragment in which no
mark was found adds nothing. The merge of a split retry starts after the sync
result of its second fragment, if either fragment found a mark. Its first
fragment is merged only then, so with a short second fragment the merge can
end up to about half a sector time after the retry's last sample. Because a
split descriptor describes the sector format, you should give a retry the same
``split`` and ``split_bit`` as the held read. If they differ, every bit is
still merged at its own written position, from the fragment that holds it in
each read.

The merge starts once the joining read's data origin is known. A read that is not
stored, finds no mark, or whose held slot is released before its origin is
known is not merged. The combined sector keeps the joining read's tag,
descriptor and set.

Samples that the retry stored before its origin was known are merged at twice
the pace of the read stream, and the merge then follows the stream, so a merge
ends within one sector time of its start and never holds back later reads. A
retry placed by its primary mark finishes its merge a few clocks after its
last sample. The scheduler document gives the exact clock of the merge's end.

The formatter result has ``held`` = 1 for a combining read that ends
``SC_FAILED`` or ``SC_MEM_ERROR`` while its own slot, or for a merged read the
held slot, stays held. The fourth read of a held slot, a read that ends in any
other code, a read that fails while another slot is held, a read with
``timing_lost`` = 1 and a merged read whose held slot was released before its
result give ``held`` = 0, even when a later read holds a slot of the same
number by then.
You can therefore count the reads of a held sector from its formatter results,
and the status record's ``reads`` field gives the same count minus one.

A merged read that is aborted still counts as one of the held slot's reads.
Its status record gives ``reads`` as the held slot's count after its merge,
minus one, even when its result comes before the merge has finished. Its
``held`` = 0 leaves the hold as it was, so the next combining read can join.
The held read of the join rule stays the read whose result first gave
``held`` = 1, and its target and FIR initial taps are the ones compared.

Retrying a failed read
~~~~~~~~~~~~~~~~~~~~~~

When a read fails, you should retry it with ``combine`` = 1 until it succeeds
or the sector has been read four times. Every retry that joins the held slot
is decoded with the samples of the reads before it, and the hardware keeps
reads that lost timing lock out of that sum, so no decision is needed between
retries. The procedure for each sector is:

#. Queue the read with ``combine`` = 1.
#. If its status record gives ``SC_OK``, stop.
#. If the sector has been read four times, report it as failed.
#. Queue the retry with ``combine`` = 1 and the same target and FIR initial
   taps, and continue at step 2.

You must count the reads of the sector yourself to stop at four, because the
held slot counts its reads from one again after a read that lost lock gives it
up. The ``unsatisfied`` count of a failed read does not enter the procedure.

The procedure can end with the slot still held, when the sector's last read was
not merged (it found no mark, was not stored or could not join). The first
combining read of the next sector releases that slot at its gate rise, so it is
never combined with the samples of another sector. Plain reads leave the slot
held, and you can write ``CTRL.RELEASE_HELD`` to give it back to them sooner.

The hardware applies these rules to reads with ``timing_lost`` = 1:

* A failed read that lost lock is not held, and its formatter result has
  ``held`` = 0. The next retry is decoded alone and is held if it fails.
* A merged retry that lost lock releases the held slot whatever its code,
  also when it is then aborted. The slot is freed at the later of the lock
  judgement and the end of the merge, and the retry is decoded alone from its
  own samples with ``reads`` = 0 and ``held`` = 0.
* A failed split read is held like any other read, but a split read in which
  either fragment found no mark is never held.

``CTRL.RELEASE_HELD`` is not part of the procedure. A release acts on the slot
that is held when it is written, whichever sector holds it. If the hardware
has already released a slot because a retry lost lock, and a failed read of
another sector has taken the hold since, a late ``RELEASE_HELD`` frees that
other sector's slot on the next cycle, or when its merge or combined read is
done with it. That sector's next retry is then decoded alone.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Case
     - Action
     - Result
   * - Primary mark missed, secondary found
     - The data origin is placed back from the secondary offset within the
       fragment and decoding is normal
     - ``SC_OK`` or ``SC_FAILED``, ``secondary_sync`` = 1
   * - Neither mark found
     - The sector leaves with zero data
     - ``SC_SYNC_MISSED``
   * - Thermal asperity
     - The loops hold and the samples are flagged. For a flagged bit the SISO
       writes L_s = 0 and takes the new hard decision from the sign of L_d.
       The symbols holding flagged bits are erasure candidates
     - ``asperity`` = 1
   * - Decoder fails, stalls or is stopped
     - The erasure map goes to RS under ``erase_policy`` if it holds at most
       min(``erase_cap``, 2t - 2) erasures, and RS decodes errors-only
       otherwise. A converged or clean sector is decoded errors-only
     - ``SC_OK`` or ``SC_FAILED`` with iteration and erasure counts
   * - Erasure decoding fails
     - RS retries errors-only before it reports failure
     - as above
   * - RS uncorrectable, or CRC mismatch (a wrong LBA included)
     - The data leaves as decoded
     - ``SC_FAILED`` with ``cause``
   * - SECDED single error
     - Corrected and counted
     - ``memory_corrected`` = 1 in the sector's status record
   * - SECDED double error in samples or LLRs
     - The bits of the word are erased
     - none
   * - SECDED double error in a decision entry
     - The sector fails
     - ``SC_MEM_ERROR``
   * - Read gate falls before the last codeword bit (not at a split)
     - The sector ends with zero data. The gate is judged against the
       codeword as its sync result places it. With the fragment's origin
       from its sync result (the stream position of its first codeword bit),
       E = origin + the fragment's codeword bits - 1, plus ``mark_len`` when
       the secondary mark lies before its last codeword bit, is the stream
       position of its last codeword bit. A whole sector has 35,328 codeword
       bits, and its secondary mark lies before its last codeword bit when
       ``secondary_offset`` < 35,328. A second fragment has
       35,328 - ``split_bit`` bits, and the mark lies before its last codeword
       bit when ``split_bit`` <= ``secondary_offset`` < 35,328. The gate falls early
       when it is high for fewer than ceil((b_W L + E + 1) / L) clocks,
       counting the clock of its rise, where b_W L is the gate position of stream
       position 0 (the search window's first block, as in the front-end
       document). Data placed late inside the search window therefore moves
       the limit with it. Only the gate of the last fragment is judged (the
       whole sector, or the second fragment of a split sector), with that
       fragment's own sync result, preamble and codeword bits. The judgement
       is made in the clock after the later of the gate fall and that sync
       result, and the next read start never cancels it. A fragment whose
       own search found no mark is not judged, so its erased bits go to the
       loop, except that a second fragment whose gate falls before its search
       window opens ends its sector as ``SC_ABORTED``. A sector in which no
       mark was found is ``SC_SYNC_MISSED`` whatever its gate length, also
       when the gate falls before its search window opens, and it leaves in
       order with no pass. The next row gives the exception for a next gate
       that rises before the sync result
     - ``SC_ABORTED``
   * - Next read gate rises soon after a gate that fell early
     - The abort is reported for the earlier read, which is still the
       newest read for the scheduler up to the clock of the next gate rise.
       The timing loop restarts its sync search at every read start, so a
       sync result belongs to the earlier read only if it arrives by the
       clock of the next rise. A sync result in that clock is judged at once,
       and the abort is reported in the same clock instead of the clock
       after. A last fragment whose sync result has not arrived by then is
       aborted in the clock of the rise, whatever its gate length and
       whether or not a mark would have been found, because its gate fell
       long before any codeword could end. For example, when the sync result
       came before the fall, a next gate that rises 1, 4 or 9 clocks after
       the fall (the gate low for that many clocks) leaves the abort in the
       clock after the fall. When the sync result comes 4 clocks after the
       fall, a gate rising 9 clocks after the fall leaves the abort 5 clocks
       after the fall, and a gate rising 4 or 1 clocks after the fall leaves
       it in the clock of that rise
     - ``SC_ABORTED`` for the earlier read
   * - No slot or entry free at a read gate rise
     - The sector is not stored
     - ``SC_OVERRUN``
   * - Write data not ready at the write gate rise
     - Postamble pattern for the whole gate, packet discarded on arrival
     - ``SC_UNDERRUN``, interrupt
   * - Write packet tag mismatch or TLAST not on beat 511
     - Sector not written (postamble pattern), packet discarded
     - ``SC_WRITE_ERROR``, interrupt
   * - Write gate falls before the last postamble bit, or a split sector's first
       gate falls before codeword bit split_bit-1 is written (a later first fall
       is at the split)
     - The sector ends
     - ``SC_ABORTED`` to the formatter
   * - Gate without a descriptor, with its op disabled, during servo,
       against the other gate or past 16 reads in flight
     - The gate is ignored and the block disarms
     - ``EV_GATE_ERROR``, flush range
   * - Datapath soft reset
     - See Clock and reset
     - ``SC_FLUSHED`` for the closed packet, flush range, interrupt

Performance targets
-------------------

Throughput
~~~~~~~~~~

No sector may overrun while the read gates rise at full rate and the load
condition holds. Full rate means one read sector every ``GATE_CLOCKS``.

The iteration count a sector needs is the number of outer iterations after
which it would converge with no budget limit, and 0 for a clean sector. The
load condition is met when every window of three consecutive sectors averages
at most 3.5 needed iterations, with one exception. A single sector may need up
to 12 if the other two sectors of every window that contains it average at
most 3.5, and there is at most one such sector in any 32 consecutive sectors.

An overrun is a sector that is not stored (``SC_OVERRUN``) or that is stopped
before the iteration count it needs, whether by a forced stop or by a budget
below M. The read stream is never back-pressured during the measurement. The
same target holds for the small build at its rate.

Latency
~~~~~~~

For a clean sector whose predecessors have all left the read stream, the last
data beat transfers within 1,500 clocks of the clock that holds the sample of
its last codeword bit, with ``m_rd_tready_i`` and ``m_st_tready_i`` held high.

ADC model
---------

The testbench ADC model produces ``adc_sample_i`` from an oversampled waveform
at the phase the block commands. The Python model and the SystemVerilog
testbench both implement it in integer arithmetic, so they produce the same
samples.

The channel gives the waveform w[i] as signed 16-bit integers at OS = 64
points per bit period T. A floating-point channel output v (in units of the
isolated transition peak) becomes w = clamp(floor(4096 v + 0.5), -32768,
32767). w[i] is 0 for i < 0 and past the end of the waveform.

Clock n = 0 is the first clock after the block's reset ends. The PI code that
the block drives in clock n takes effect in clock n + 4 (PI_LATENCY = 4). With
c_n the value of ``pi_code_o`` in clock n and c_n = 0 for n < 0, the effective
code is e_n = c_(n-4). The model unwraps it into the phase p_n in units of
T/128, and starts again at every rise of the read gate:

* p_(-1) = 0 and e_(-1) = 0,
* in a clock n in which ``rd_gate_i`` is high and was low in clock n - 1,
  p_n = ((e_n + 64) mod 128) - 64, the signed 7-bit value of e_n,
* in every other clock, p_n = p_(n-1) + d_n, where
  d_n = ((e_n - e_(n-1) + 64) mod 128) - 64 is the signed 7-bit difference.

The formatter places every read gate against the disc, so whole bit periods
that the phase gained or lost in an earlier gate must not move a later gate
against its data. Within a gate the phase is continuous. The effective code is
0 at the rise of a gate that comes at least 9 clocks after the previous gate
fell, so such a gate starts at p = 0.

Sample k of clock n (k = 0 .. L-1) is taken at x = (n L + k) 128 + p_n, in
units of T/128. A larger code samples later. Because OS/128 = 1/2, the point
index is i = floor(x / 2) and the weight of the next point is (x mod 2) / 2.
The model forms twice the interpolated value as an integer:

* s = 2 w[i] when x is even,
* s = w[i] + w[i+1] when x is odd.

The ADC code is then

    adc = clamp(floor((s G + 2^S) / 2^(S+1)), -32, 31)

which is the interpolated value times G / 2^S, rounded half up. G
(``ADC_GAIN``, default 1) and S (``ADC_SHIFT``, default 8) are testbench
constants, set with the plusargs ``+adc_gain=`` and ``+adc_shift=``. Every
product is formed in 64-bit signed arithmetic and floor is toward minus
infinity. The samples of clock n appear on ``adc_sample_i`` in clock n, lane k
holding sample k.

Concurrent requests
-------------------

Wherever two requests can meet on one resource, the outcome is fixed as
follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same clock
     - Outcome
   * - Descriptor transfer and a gate rise of its op
     - The gate cannot pair with it. If no older descriptor of that op is
       queued the gate is an error, and the new descriptor is discarded with
       the queue
   * - Read and write gate rise together, or one rises while the other is
       high
     - Each rising gate is an error, a gate already high continues
   * - Commit of set s and a sector start with set s
     - The sector start wins, its set becomes busy and the commit waits
   * - Commit copy and an APB write to the same shadow word
     - The copy takes the shadow as it was before the write, the new value
       waits for the next commit
   * - Commit copy and a new COMMIT request for the same set
     - The copy happens and the request stays pending, so a second copy
       follows
   * - Event and a W1C write of its ``IRQ_STATUS`` bit
     - The bit stays set
   * - Flush range report and a W1C write of ``FLUSH_RANGE.VALID``
     - ``VALID`` stays set with the new range
   * - Counter increment and a write that clears it
     - The counter takes the increment alone
   * - Soft reset and a read beat in flight
     - The packet is closed as described under Clock and reset
   * - Soft reset and a write beat in flight
     - The beat is taken, and the write path keeps its position and the
       packets owed
   * - Soft reset and a descriptor transfer
     - A descriptor accepted before the pulse is discarded and reported, none
       is accepted in the pulse cycle
   * - ``SOFT_RESET`` written during a flush
     - Ignored
   * - ``REARM`` written while armed, during a flush or together with
       ``SOFT_RESET``
     - Ignored
   * - Gate rise while disarmed or during a flush
     - Ignored, with no event
   * - ``RELEASE_HELD`` and RS success of the combined read
     - The slot is released once
   * - ``RELEASE_HELD`` while a combining read is in flight
     - The slot is released and the retry is decoded alone
   * - APB access while the block is in reset
     - ``pready_o`` is low until reset ends, then the access completes against
       the reset values
   * - APB access in the first clock after reset
     - Completes normally
   * - Hardware reset in mid-access
     - The access stalls while ``pready_o`` is low and then completes against
       the reset values, so a write issued before the reset lands after it
   * - Write gate falls and rises again for a split sector's second fragment
     - Only a descriptor with ``split`` = 1 continues. Otherwise the rise is a
       new sector
   * - ``CTRL.READ_ENABLE`` cleared while a read sector is in flight
     - The sector completes, the next read gate is an error
