Sobral-BISR interface specification
===================================

Sobral-BISR is a test-access and memory-repair hub for one power domain. One
instance is placed per domain and the instances are chained hop by hop from the
chip's two test pins. Each hub has an upstream and a downstream serial port,
an APB3 slave for boot firmware, a shared test bus to the SRAM instances of its
domain, a serial repair chain through their repair ports, and a scan interface
to up to 64 segments. Instances differ only in their parameters.

This document specifies what is seen at the ports and in the registers. Every
number a testbench needs is given once, here. Constants, codes and field
positions also appear by name in the package ``sbr_pkg``.

Clocking and reset
------------------

The hub runs on one clock, ``i_clk`` (480 MHz in the reference flow), with one
synchronous active-low reset, ``i_rst_n``. The APB slave, the SRAM test bus,
the repair chain and the segment interface are synchronous to ``i_clk``. The
two receive wires, ``i_pwr_good`` and ``i_wake_req`` are asynchronous and pass
through two-flop synchronizers. Each hub is reset alone; a reset of one hub is
the only partial reset in the system.

From the first rising clock edge with ``i_rst_n`` low until reset ends, the hub
holds both send wires low and drives every
select, enable, shift, capture, update, ``o_mem_ready``, ``o_wake_ack``,
``o_irq`` and ``o_pready`` low. No port accepts a transfer while the logic
behind it is in reset, from the first cycle of reset on. The first cycle
after reset, which ends at the first edge that samples ``i_rst_n`` high,
accepts an APB access and samples the receive wires.

After reset every register takes its reset value (so the boot mode is BIST),
the sequence number expected by the engine is 0 with no replay possible, both
send sides are DOWN, and both links train again as described under
`Link states and training`_. The staging RAM and the receive buffers are not
reset and are never read before they are written.

A reset of the hub while its domain is awake drops ``o_mem_ready`` and
``o_wake_ack`` with ``i_wake_req`` high. When reset ends, a BIST run starts,
which rewrites every instance and the repair latches, and ``o_wake_ack`` rises
again with ``o_mem_ready``. No SRAM contents survive a hub reset.

The neighbours of a hub in reset lose lock within 32 bit times, drop their send
sides toward it to DOWN and answer packets for it with NO_ROUTE. Packets that
were in flight through it are lost or arrive aborted.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - port
     - dir
     - width
     - function
   * - ``i_clk``
     - in
     - 1
     - hub clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous active-low reset
   * - ``i_up_rx``
     - in
     - 1
     - upstream receive wire, asynchronous
   * - ``o_up_tx``
     - out
     - 1
     - upstream send wire
   * - ``i_dn_rx``
     - in
     - 1
     - downstream receive wire, tied low on the last hub
   * - ``o_dn_tx``
     - out
     - 1
     - downstream send wire
   * - ``i_pwr_good``
     - in
     - 1
     - SRAM supply of the domain is good, asynchronous
   * - ``i_wake_req``
     - in
     - 1
     - wake request, asynchronous; falling edge is the power-off request
   * - ``o_wake_ack``
     - out
     - 1
     - wake acknowledge
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB3 control
   * - ``i_paddr``
     - in
     - 12
     - APB3 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB3 write data
   * - ``o_prdata``
     - out
     - 32
     - APB3 read data
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB3 ready and error
   * - ``o_irq``
     - out
     - 1
     - level interrupt
   * - ``o_mem_ready``
     - out
     - 1
     - functional SRAM access in the domain is allowed
   * - ``o_tb_addr``
     - out
     - ADDR_W
     - test bus word address
   * - ``o_tb_wdata``
     - out
     - 32
     - test bus write data
   * - ``o_tb_we``
     - out
     - 1
     - test bus write enable
   * - ``o_tb_sel``
     - out
     - NUM_MEMS
     - one select per SRAM instance
   * - ``i_tb_rdata``
     - in
     - NUM_MEMS x 32
     - read data of each instance
   * - ``o_rep_shift``, ``o_rep_sdi``, ``o_rep_update``
     - out
     - 1
     - repair chain shift enable, serial data and update
   * - ``i_rep_sdo``
     - in
     - 1
     - repair chain serial data from the last instance
   * - ``o_seg_sel``
     - out
     - NUM_SEGS
     - one-hot segment select
   * - ``o_seg_capture``, ``o_seg_shift``, ``o_seg_update``
     - out
     - 1
     - segment capture, shift and update
   * - ``o_seg_tdi``
     - out
     - 1
     - segment scan input
   * - ``i_seg_tdo``
     - in
     - NUM_SEGS
     - segment scan outputs
   * - ``i_seg_busy``
     - in
     - NUM_SEGS
     - segment controller busy, synchronous to ``i_clk``; tied low for a segment without a controller

.. list-table:: Parameters
   :header-rows: 1
   :widths: 20 20 60

   * - parameter
     - default
     - meaning
   * - ``HUB_ID``
     - 0
     - 4-bit identity returned in every response
   * - ``NUM_MEMS``
     - 8
     - SRAM instances, 1 to 16
   * - ``ADDR_W``
     - 11
     - test bus address width
   * - ``MEM_WORDS``
     - 2^ADDR_W each
     - words of each instance, up to 2^ADDR_W, a multiple of the row size
   * - ``MEM_COL_BITS``
     - 2
     - a row is 2^MEM_COL_BITS words
   * - ``NUM_SEGS``
     - 32
     - scan segments, 1 to 64

The row of a word address is ``addr >> MEM_COL_BITS``. Row fields are
``ROW_W = ADDR_W - MEM_COL_BITS`` bits wide.

Line code
---------

Each serial wire carries Manchester code with IEEE 802.3 polarity at one bit
per eight hub cycles. A 0 is sent as a high half-bit followed by a low
half-bit, a 1 as a low half-bit followed by a high half-bit, and every half-bit
lasts four cycles of the sender's clock. The two ends of a wire run on
independent clocks. The receiver oversamples the wire, re-times every bit on
its mid-bit edge, and must decode a sender whose rate differs from its own by
up to plus or minus 2% with any phase.

The wire carries data bits and control symbols. Data bits are sent in flits of
32 bits, least significant bit first, with no framing of their own. A control
symbol lasts eight bit times (64 cycles). It starts with a sync of three high
half-bits and one low half-bit, which Manchester data cannot produce, followed
by a 6-bit code word sent as six Manchester bits, bit 0 first. The code word is
``{parity, info[4:0]}`` with even parity over all six bits. A sender with
nothing else to send sends IDLE, so the wire never rests while the hub is out
of reset.

.. list-table:: Control symbols
   :header-rows: 1
   :widths: 16 14 20 50

   * - symbol
     - info
     - where
     - meaning
   * - IDLE
     - 0x01
     - flit boundary
     - fill, keeps the receiver locked; also allowed between flits of a packet
   * - START
     - 0x02
     - flit boundary
     - a packet follows
   * - END
     - 0x03
     - flit boundary
     - end of packet, right after the trailer
   * - ABORT
     - 0x04
     - flit boundary
     - ends the packet in progress as bad
   * - RESYNC(id)
     - 0x06 + id
     - flit boundary
     - credit resync marker, id is one bit
   * - TOKEN
     - 0x08
     - any bit boundary
     - one credit returned
   * - RREQ
     - 0x09
     - any bit boundary
     - asks the other end's sender to resync
   * - XOFF
     - 0x0A
     - any bit boundary
     - stop request (lease)
   * - XON
     - 0x0B
     - any bit boundary
     - start request
   * - RACK(id, free)
     - 0x10 + 8 id + free
     - any bit boundary
     - resync acknowledge, free is 0 to 4

Symbols marked "flit boundary" are boundary symbols and never appear between
two data bits of one flit. The others are inserted symbols and may appear at
any bit boundary, including inside a flit, so that a credit never waits behind
a flit. A sender inserts a pending inserted symbol at its next bit boundary,
ahead of data and after any symbol already on the wire, in the priority order RACK, TOKEN, RREQ, XOFF or XON. Every
other info value, a RACK with free above 4 and a parity error are code errors.

A receive side is locked after two valid symbols in a row. A valid symbol has
a correct sync, correct parity and an assigned code. While it is not locked,
the receive side acts on nothing it decodes. It drops to DOWN after 32 bit
times (256 cycles) without a valid data bit or valid symbol. A code violation
or a code error while locked is a framing error and does not by itself drop
the lock. After a violation the receiver counts no further violation until it
is aligned again, which it is at the next sync or at the next mid-bit edge it
can tell from data (an edge after two equal half-bits). Data bits decoded after
that are valid data bits again, for the lock and for returning the credits of
discarded flits, so a flipped half-bit costs one framing error and the packet
it hit.

Besides the rate offset, the receiver tolerates one cycle of the sender's
clock of jitter on every edge.

Packets
-------

A packet on the wire is START, a header flit, 0 to 8 payload flits, a trailer
flit and END. IDLE may appear between flits of a packet when the sender runs
out of data, and inserted symbols may appear anywhere. The header's length
field gives the number of payload flits, so the receiver knows which flit is
the trailer without waiting for END.

.. list-table:: Command header
   :header-rows: 1
   :widths: 20 12 68

   * - field
     - bits
     - use
   * - hop count
     - 31:28
     - hubs still to pass; the packet is consumed where it is zero
   * - opcode
     - 27:24
     - see `Commands`_
   * - length
     - 23:20
     - payload flits, 0 to 8
   * - sequence
     - 19:12
     - checked for state-changing commands
   * - argument
     - 11:0
     - register word address, or segment, bank and chunk

.. list-table:: Response header
   :header-rows: 1
   :widths: 20 12 68

   * - field
     - bits
     - use
   * - hub id
     - 31:28
     - ``HUB_ID`` of the responding hub
   * - code
     - 27:24
     - see `Response codes`_
   * - length
     - 23:20
     - payload flits, 0 to 8
   * - sequence
     - 19:12
     - the command's sequence number, echoed
   * - detail
     - 11:0
     - code-specific, zero unless stated

The trailer is ``{16'h0000, crc}``. The CRC-16 uses the polynomial 0x1021 and
the initial value 0xFFFF, with no reflection and no final inversion. It covers
every header and payload bit in wire order, so each flit enters it least
significant bit first, and is computed one bit at a time as
``crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ bit) ? 16'h1021 : 16'h0000)``. A
stomped trailer is ``{16'h0000, ~crc}``.

The receiver checks the trailer when it arrives. A trailer equal to
``{0, crc}`` ends the packet good. A trailer equal to ``{0, ~crc}`` ends it bad
and counts a stomped packet. Any other trailer ends it bad and counts a CRC
error. A packet that ends bad is never executed. The sending port computes a
fresh CRC for every packet it sends, so a hub that changes the hop count of a
forwarded packet sends a correct trailer for the new header. A bad packet that
is forwarded leaves with a stomped trailer if its trailer had arrived, and
with ABORT in place of a trailer otherwise. The buffer entry that becomes its
bad end is not sent. A packet whose header became the bad end therefore leaves
nothing, or START and ABORT if its START had already left, and a flit whose
first bits had already left is finished with zero bits before the ABORT.
Responses relayed upstream are sent in the same way.

Framing errors
~~~~~~~~~~~~~~

Each of the following is a framing error while the receive side is locked:

* a code violation, or a code error;
* a boundary symbol between two data bits of one flit;
* a data bit outside a packet (counted once for a run of bits);
* START inside a packet;
* END anywhere but right after the trailer, or a data bit after the trailer;
* a header whose length field is above 8;
* a flit that finds the receive buffer full;
* the receive side dropping to DOWN inside a packet.

Every framing error increments the port's framing error counter, makes the
port send RREQ, and makes the port's own sender start a resync because tokens
sent to it may have been lost. After a framing error the receiver discards the
line up to the next START, and a START that is itself the framing error opens
the next packet. Stray data bits are counted once, when they begin. After
reset and after a loss of lock, the receiver discards up to the first START
without counting an error. A trailer may be followed only by inserted symbols
and END.

A framing error, or an ABORT, inside a packet whose header has entered the
receive buffer and whose end has not, ends that packet as bad in stream order
without using a buffer slot: the newest unread entry of the buffer, which then
belongs to that packet, becomes the packet's bad end, or, when the buffer holds
no unread entry, a one-entry pending flag supplies the bad end as the next
entry read. If the header has not entered the buffer, the broken packet leaves
no trace and no earlier packet is affected. A packet is complete when its
trailer has been checked, so an error between the trailer and END affects no
packet. ABORT outside a packet is ignored. ABORT between a trailer and END
breaks the rule on what may follow a trailer, so it is a framing error there
and nowhere else.

A flit that finds the buffer full is dropped. That needs a corrupted symbol
that still decodes, such as a forged TOKEN, so it never appears in a clean
run.

Each port counts CRC errors, stomped packets received and framing errors in
8-bit counters that saturate at 255. They are read in ``UP_ERRORS`` and
``DN_ERRORS`` and cleared together by ``LINK_CTRL``.

Credit flow control
-------------------

Each direction of each hop has a four-flit buffer at its receiver and a credit
counter C at its sender. This is hop-by-hop credit flow control with the
receive buffer sized to the credit round trip and credits counted in fixed
units of one flit. The buffer covers the credit round trip as the N1 area does
in "Buffer Management and Flow Control in the Credit Net ATM Host Interface",
section 3.1, and the periodic resync follows the credit synchronization of the
STP-ISS flow control survey for onboard networks, section "Developed flow
control mechanism".

The sender may start a flit (header, payload or trailer) only while C is above
zero, and each flit costs one credit when it starts. ABORT and control symbols
cost nothing. The receiver returns one TOKEN for every slot freed by reading a
real entry out of its buffer (the pending bad end frees nothing) and one for
every complete flit that arrived and was not stored. A freed slot's TOKEN
starts within two bit times, or after the symbol already on the wire, unless a
RACK is waiting. On TOKEN
the sender sets C to ``min(C + 1, 4)``.

With C the sender's credits, I the flits in flight, O the flits in the
receiver's buffer, U the slots freed and not yet returned and T the tokens in
flight, ``C + I + O + U + T = 4`` at every instant of a loss-free link. At rest
``C + O = 4``. The credit round trip of one flit (256 cycles), its decode, at
most one bit of wait (8), the TOKEN (64) and its decode is under two flit
times, so four credits keep the link busy.

Resync
~~~~~~

A noisy line can lose flits and tokens, so the counts are resynchronized. The
sender starts a resync:

* after every 16th packet it sends (a packet ends with END or ABORT);
* after any framing error on its own port's receive wire;
* when it receives RREQ;
* when C has been zero with a flit waiting for 1,024 cycles;
* while its send side is DOWN and its receive side is locked (training).

The sender sends RESYNC(id) at the next flit boundary, which may be inside a
packet, counts the flits it starts after the marker (n) and keeps sending on
its present credits. The receiver, on taking the marker while locked, replies
RACK(id, 4 - O), with O the buffer occupancy in the cycle the marker is
decoded, ahead of any later token, and drops the tokens it still owed. A slot
read in that same cycle counts as occupied and its TOKEN stays owed. A flit
that starts in the cycle a RACK is decoded counts in n. On RACK with the
current id the sender sets ``C = max(free - n, 0)``. Tokens that crossed the
marker are overwritten, and lost flits and tokens are restored. A RACK with
another id is ignored. If no RACK arrives within 1,024 cycles of the marker,
the sender sends a new marker at the next flit boundary, counting n from zero again. The id toggles with
every marker sent, whether it starts a resync, retries one or trains the link,
and the first marker after reset carries id 1. A marker that was requested but
not sent before the send side went DOWN takes no id,
so the late RACK of a marker that was given up is never taken for the next
one. When the send side goes DOWN, an outstanding marker is given up. A RACK
that arrives while no marker is outstanding is ignored.
A trigger that comes while a resync is outstanding is merged into it, except
that a framing error, an RREQ or a 16th packet that comes after the marker was
sent starts one more resync after the outstanding one completes. Starvation is
not timed while a resync is outstanding.

Stop and start
~~~~~~~~~~~~~~

Software sets a stop request per port in ``LINK_CTRL``. While it is set, the
port's receiver makes XOFF pending at once and every 256 cycles, and sends it
as an inserted symbol. When it is
cleared, the receiver sends XON once. The sender that receives XOFF finishes
the packet in progress under its normal credits and starts no new packet until
XON arrives or 1,024 cycles pass without XOFF. This is the stop and start link flow
control of "Buffer Management and Flow Control in the Credit Net ATM Host
Interface", section 3, made a lease so that a lost XON cannot stop a link for
good. Stopping at a packet boundary keeps a half-sent response from holding
the response merge of the next hub.
Control symbols and resync markers are never stopped.

Link states and training
~~~~~~~~~~~~~~~~~~~~~~~~

The send side of a port is DOWN after reset and from the cycle after its own
port's receive side goes DOWN, and then its credit counter is zero. While DOWN it sends
IDLE and, once its receive side is locked, a resync marker every 1,024 cycles
until a RACK with the current id makes it UP with
``C = free``. A packet in progress when the send side goes DOWN ends with ABORT
at the next flit boundary, or with END when the flit on the wire is its
trailer, because the packet is then complete. While the send side is DOWN, the port accepts and
discards the flits offered to it for sending. A tied-off downstream port
therefore never comes up, and its send side stays DOWN.

Routing
-------

The router reads the upstream port's receive buffer. A packet whose header
has hop count zero is consumed by this hub. Otherwise, if the downstream send
side is UP in the first cycle the header is at the head of the receive buffer,
the packet is forwarded with its hop count
decremented, flit by flit, as credits allow. Head-of-line blocking behind a
forwarded packet is accepted. If the downstream send side is DOWN, the packet
is consumed here and answered with NO_ROUTE when it ends good, which also
covers a hop count that runs past the last hub. A bad packet is never
answered. If the downstream port drops in the middle of a forwarded packet,
the rest of that packet is discarded and the downstream port emits ABORT if it
still drives its wire.

Responses always travel upstream and are never consumed by a hub. The
response merge joins local responses and the downstream port's received
responses onto the upstream send port with packet-level round robin, so two
packets are never interleaved and neither source waits more than one packet
while the other has one ready. Commands may wait on responses, but responses
never wait on commands, so the chain cannot deadlock while the tester drains
its receive side.

Commands
--------

The instrument access engine executes one command at a time in arrival order
and answers every good packet consumed by its hub with exactly one response,
in command order. A command is executed only after its packet ends good. A bad
packet is dropped without a response and the tester retries on its own
timeout.

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 10 58

   * - command
     - opcode
     - length
     - sequence checked
     - effect and response
   * - PING
     - 0
     - 0
     - no
     - none; OK with length 2, payload ``ID`` then ``PARAM``
   * - REG_READ
     - 1
     - 0
     - no
     - reads one register; OK with length 1 and the data
   * - REG_WRITE
     - 2
     - 1
     - yes
     - writes one register with the payload; OK with length 0
   * - SHIFT_LOAD
     - 3
     - 8
     - no
     - writes one chunk of a staging bank; status, length 0
   * - SHIFT_COMMIT
     - 4
     - 1
     - yes
     - capture, shift and update of one segment from a bank; status, length 0
   * - SHIFT_READ
     - 5
     - 0
     - no
     - none; OK with length 8 and one chunk of capture data

For REG_READ and REG_WRITE the argument's bits 9:0 are the register word
address and bits 11:10 must be zero. The engine checks a good packet in this
order, and the first check that fails gives the response:

#. consumed because the downstream port is DOWN: NO_ROUTE, with the hop count
   as received in detail bits 3:0;
#. opcode not in the table: BAD_OPCODE;
#. length not as in the table: BAD_LEN;
#. for REG_WRITE and SHIFT_COMMIT, the sequence rule below;
#. the command's own checks, described with each command.

Response codes
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - code
     - value
     - meaning
   * - OK
     - 0
     - executed
   * - SEQ_ERR
     - 1
     - sequence number not expected; detail bits 7:0 hold the expected value
   * - BUSY
     - 2
     - resource in use, not executed, sequence not advanced
   * - ABORTED
     - 3
     - the bank's last commit was aborted
   * - NO_ROUTE
     - 4
     - downstream port DOWN, packet consumed here
   * - BAD_OPCODE
     - 5
     - opcode not defined
   * - BAD_LEN
     - 6
     - payload length wrong for the opcode, or shift length out of range
   * - BAD_ADDR
     - 7
     - register unmapped or read-only, or segment out of range
   * - NOT_READY
     - 8
     - staging data not valid for the request
   * - NO_POWER
     - 9
     - domain power not good
   * - REFUSED
     - 10
     - write refused while the sequencer runs

Sequence numbers
~~~~~~~~~~~~~~~~

The engine keeps an expected sequence number E (reset 0), the last executed
number L and a replay-valid bit (reset 0). E and the replay-valid bit are
readable in ``SEQ_STATE``. A state-changing command whose sequence number
equals E is executed, L takes E, E advances by one with 255 followed by 1, the
replay-valid bit is set, and the response is cached. One whose number equals L
while the replay-valid bit is set is a retry: the cached response is sent
again and nothing is executed. Any other number gets SEQ_ERR with E in the
detail field.

Because 0 follows only a reset, a tester that sees SEQ_ERR with expected value
0 knows that the hub was reset and lost its state, even at the point where its
own numbering wraps. Until the first state-changing command after reset
executes, no number counts as a retry, so a retry that crosses a reset of the
hub gets SEQ_ERR with expected value 0 and never a cached answer.

A command rejected with SEQ_ERR or BUSY does not advance the sequence. A
command answered with BAD_ADDR, BAD_LEN, REFUSED, NOT_READY or NO_POWER after
passing the sequence check has been executed: the sequence advances and that response is
cached. PING, REG_READ, SHIFT_LOAD and SHIFT_READ carry a number that is
echoed and not checked. A lost SHIFT_LOAD may be resent only before the
SHIFT_COMMIT of its bank is sent, and a lost SHIFT_READ only before the next
SHIFT_LOAD of its bank, because a load that follows a completed commit clears
the bank's capture. The commit's answer, OK or NOT_READY, tells whether every
load it covers arrived.

Staging banks and shifts
~~~~~~~~~~~~~~~~~~~~~~~~

Shift data is staged in two banks of 4,096 bits. A bank is 16 chunks of 8
words, and bit k of a bank is bit ``k mod 32`` of word ``k / 32``. Each chunk
has a valid bit and each bank has a captured flag and an aborted flag, all
cleared by reset.

.. list-table:: Shift arguments
   :header-rows: 1
   :widths: 20 20 60

   * - command
     - argument bits
     - field
   * - SHIFT_LOAD, SHIFT_READ
     - 3:0
     - chunk
   * - SHIFT_LOAD, SHIFT_READ
     - 4
     - bank
   * - SHIFT_COMMIT
     - 5:0
     - segment
   * - SHIFT_COMMIT
     - 6
     - bank
   * - SHIFT_COMMIT
     - 7
     - capture requested

The bank of every shift command is decided at its header. A SHIFT_LOAD or
SHIFT_READ naming the bank in commit answers BUSY, and the flits of a BUSY load
are drained with no effect. A SHIFT_LOAD or SHIFT_COMMIT naming a bank that an
earlier SHIFT_READ is still reading for its response waits until that read has
taken its last word, so a capture response never carries later data.

A SHIFT_LOAD has an effect only when its packet ends good. It then writes its
eight payload words into the chunk, in order, sets the chunk's valid bit,
clears the bank's aborted flag, and answers OK. If the bank's captured flag
was set, the load first clears every valid bit of the bank and the captured
flag. A load whose packet ends bad, and a load whose corrupted header named
another bank, chunk or hub, leaves the data and flags of every bank exactly as
they were.

Each bank is held in its own 256 x 32 single-port RAM. Chunk c, word w is RAM
word 8c + w, and words 128 to 135 are the bank's landing slot. A load writes
its payload words into the landing slot of its bank as they arrive, and only
when its packet ends good copies the slot into the chunk, one word read and
one word written in turn, 16 cycles in all. The copy is part of the load's
execution: the engine takes no further flit until the last word is written,
and the bank's flags change before the next command is decoded. Landing
writes, copies, the commit engine and capture reads for responses share each
RAM's one port with exactly one owner per cycle. The rules above keep them
apart, so none of them waits for another. Two RAMs are needed because both
banks with their landing slots take 272 words, more than one 256-word macro,
and eight landing words in flip-flops would not fit the flip-flop budget.

SHIFT_COMMIT carries the shift length in bits in payload bits 12:0. After the
sequence check it is answered at once: BUSY while the commit engine is active
(sequence not advanced), BAD_ADDR for a segment at or above ``NUM_SEGS``,
BUSY while the named segment's ``i_seg_busy`` bit is high (sequence not
advanced), BAD_LEN for a length of 0 or above 4,096, NO_POWER while ``i_pwr_good`` is low,
NOT_READY unless every chunk the length covers (chunks 0 to
``(length - 1) / 256``) is valid and the bank's captured flag is clear, and
otherwise OK. An accepted commit clears every valid bit of the bank, so each
chunk must be loaded again before the next commit of that bank, and starts the
commit engine.

The commit engine drives the segment interface as follows, one step per cycle:

#. ``o_seg_sel`` selects the segment (one-hot) and stays until the last step.
#. If capture was requested, ``o_seg_capture`` is high for one cycle.
#. For ``length`` cycles ``o_seg_shift`` is high and ``o_seg_tdi`` carries
   bank bit k in the k-th cycle, starting at bit 0. In the same cycle the hub
   samples ``i_seg_tdo`` of the selected segment, the value before the shift
   edge, and writes it back as bank bit k.
#. ``o_seg_update`` is high for one cycle.
#. ``o_seg_sel`` falls.

The hub samples ``i_seg_busy`` in the cycle in which it decides a commit,
which is never earlier than the cycle after the update pulse of the commit
before it. A segment controller that raises its busy bit in the cycle after
an update pulse therefore never sees a commit start while it is busy. A bit
that rises after a commit was accepted does not stop that commit.

A segment shifts on every rising clock edge at which shift is high and its
select is set, captures on an edge with capture high and updates on an edge
with update high. When the commit completes, the valid bits of the chunks it
covered and the bank's captured flag are set. The commit runs beside the
command path, so loads into the other bank continue at line rate. No segment
sees shift or update before its commit's packet has passed its CRC and the
sequence check, and a retried commit is never applied twice.

A power-off request or a watchdog expiry stops a running commit within 64
cycles with no update pulse, drops the select, and sets the bank's aborted
flag. SHIFT_READ checks, in order: bank in commit, BUSY; aborted flag set,
ABORTED; captured flag clear or chunk not valid, NOT_READY; otherwise OK with
the chunk's eight words as payload.

Register access
---------------

Packets (REG_READ and REG_WRITE) and APB meet at one register file with one
access port. When both request in the same cycle, the packet access goes
first and the APB transfer waits one cycle. An APB transfer completes with one
wait state, or two after a collision. ``PSLVERR`` is set for an unmapped
address, for a write to a read-only register and for a refused write, and a
read with ``PSLVERR`` returns zero. ``i_paddr[1:0]`` is ignored. The same
cases answer a packet with BAD_ADDR or REFUSED.

Writes to ``BOOT_CTRL``, ``MARCH_LEN``, ``MARCH_ELEM`` and ``RECORD`` are
refused while ``SEQ_STATUS[4]`` is set. A write to ``RECORD``
in the cycle in which a completed run writes the record is refused as well,
and the record keeps the run's result. Where hardware and
software change one register in the same cycle, the outcome is given with the
register.

Register map
~~~~~~~~~~~~

Offsets are byte addresses on APB. A packet uses the word address, the offset
divided by four. Fields not listed read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - offset
     - register
     - access
     - fields (reset value)
   * - 0x000
     - ID
     - RO
     - [31:16] 0x5B15, [15:8] version 0x01, [3:0] ``HUB_ID``
   * - 0x004
     - PARAM
     - RO
     - [4:0] ``NUM_MEMS``, [12:8] ``ADDR_W``, [18:16] ``MEM_COL_BITS``, [30:24] ``NUM_SEGS``
   * - 0x010
     - LINK_CTRL
     - RW
     - [0] upstream stop request (0), [1] downstream stop request (0), [8] counter clear, write 1, reads 0
   * - 0x014
     - LINK_STATUS
     - RO
     - [0] upstream receive locked, [1] upstream send UP, [4:2] upstream credits, [8] downstream receive locked, [9] downstream send UP, [12:10] downstream credits
   * - 0x018
     - UP_ERRORS
     - RO
     - [7:0] CRC errors, [15:8] stomped packets, [23:16] framing errors
   * - 0x01C
     - DN_ERRORS
     - RO
     - as ``UP_ERRORS`` for the downstream port
   * - 0x020
     - SEQ_STATE
     - RO
     - [7:0] expected sequence number (0), [8] replay valid (0)
   * - 0x030
     - IRQ_STATUS
     - W1C
     - [0] done, [1] unrepairable, [2] watchdog, [3] chain check, [4] link error (0)
   * - 0x034
     - IRQ_ENABLE
     - RW
     - bits as ``IRQ_STATUS`` (0)
   * - 0x040
     - BOOT_CTRL
     - RW
     - [0] boot mode, 0 BIST, 1 reload (0); [1] start run, write 1, reads 0; [4] solid background (1); [5] checkerboard background (0); [12:8] watchdog exponent (20)
   * - 0x044
     - SEQ_STATUS
     - RO
     - [2:0] sequencer state (0 idle, 1 chain clear, 2 first pass, 3 repair chain, 4 re-run, 5 reload, 6 ready, 7 stopping); [4] running; [5] memory ready; [6] chain check failed; [7] watchdog expired; [8] reload fell back to BIST; all 0 after reset
   * - 0x048
     - MARCH_LEN
     - RW
     - [3:0] number of march elements (6)
   * - 0x060 + 4e
     - MARCH_ELEM[e]
     - RW
     - e = 0 to 7; [10:0] march element (March C- in elements 0 to 5, zero in 6 and 7)
   * - 0x080 + 4i
     - LIVE[i]
     - RO
     - i below ``NUM_MEMS``; [2:0] live state (NOT_RUN), [4] watchdog timeout (0), [31:16] row (0)
   * - 0x0C0 + 4i
     - RECORD[i]
     - RW
     - i below ``NUM_MEMS``; [2:0] state (0), [31:16] row (0)

Counter clear in ``LINK_CTRL`` takes effect in the cycle after the write, and
a counter increment in that cycle leaves the counter at 1. An ``IRQ_STATUS`` event and a write of 1 to the same bit in
the same cycle leave the bit set. The link error event is any CRC error,
stomped packet or framing error on either port, also when its counter is
saturated. ``o_irq`` is high while any bit
of ``IRQ_STATUS & IRQ_ENABLE`` is set. Row fields hold ``ROW_W`` bits and
ignore the upper bits of a write.

SRAM test bus
-------------

Every SRAM instance is wrapped so that it meets this contract. A cycle with
``o_tb_sel[i]`` high and ``o_tb_we`` low is a read of word ``o_tb_addr`` of
instance i. Its data appears on ``i_tb_rdata[i]`` in the next cycle and holds
until the next read of that instance, because a write leaves it unchanged. A
cycle with ``o_tb_sel[i]`` and ``o_tb_we`` high writes ``o_tb_wdata`` at the
rising edge. Several selects may be high in one cycle for a read or a write,
and then every selected instance performs the same operation. An instance is
never selected with an address at or above its ``MEM_WORDS``. The test bus is
idle (every select low) whenever the march engine is idle.

Each instance has one spare row and a repair register of ``1 + ROW_W`` bits,
``{enable, row}``. While enable is set, every access to the given row reaches
the spare row.

Repair chain
------------

The repair registers form one serial chain. The hub's ``o_rep_sdi`` enters
instance 0, the serial output of instance i enters instance i + 1, and the
serial output of instance ``NUM_MEMS - 1`` returns on ``i_rep_sdo``. Each
instance holds a shift register of ``1 + ROW_W`` bits that takes the incoming
bit at its top (the enable position) and passes out its bit 0 (row bit 0), and
a repair latch behind it.

On every rising edge with ``o_rep_shift`` high, every shift register shifts by
one. The hub samples ``i_rep_sdo`` at the same edge, before it shifts. On a
rising edge with ``o_rep_update`` high, every instance copies its shift
register into its repair latch. A full load is ``L = NUM_MEMS x (1 + ROW_W)``
bits, sent as the field of instance ``NUM_MEMS - 1`` first, row bit 0 first
and enable last, then instance ``NUM_MEMS - 2``, down to instance 0.

Every chain operation shifts the L bits, shifts the same L bits a second time
while checking that the bits returning on ``i_rep_sdo`` equal the bits of the
first shift in order, and then, only if every returned bit matched, pulses
update. A mismatch is a chain check failure: no update pulse is given,
``SEQ_STATUS[6]`` and the chain check interrupt are set, and the outcome is
given with each operation below.

March BIST
----------

One march engine with one comparator is shared by every instance. A program
of up to eight elements is held in ``MARCH_ELEM`` and ``MARCH_LEN`` and resets
to March C-. Each element has an address order and up to four operations.

.. list-table:: March element
   :header-rows: 1
   :widths: 15 85

   * - bits
     - field
   * - 10
     - order: 0 ascending, 1 descending
   * - 9:8
     - index of the last operation (0 to 3)
   * - 2j+1:2j
     - operation j: bit 2j is 1 for a write and 0 for a read, bit 2j+1 is 1 for inverted data

The reset program is March C-: ascending w0; ascending r0, w1; ascending r1,
w0; descending r0, w1; descending r1, w0; ascending r0. A ``MARCH_LEN`` of 0
runs no element, and values above 8 run eight.

A background gives the data of every word: solid is 0x00000000, and the row
checkerboard is 0x55555555 on even rows and 0xAAAAAAAA on odd rows. True data
is the background and inverted data is its complement. A run uses the
backgrounds enabled in ``BOOT_CTRL``, solid first, each for the whole program.
With neither enabled, solid is used.

Instances that take part in a pass are served together, address by address,
over the addresses of the largest taking part. At each address the
operations of the element are performed in order, each one broadcast with the
selects of every taking-part instance whose size exceeds the address. After a
read, the single comparator compares each selected instance's held data with
the expected data, one instance per cycle, and the next read is issued after
the last comparison. The order of operations seen by each instance is exactly
the march. A miscompare sends the instance and its row to the allocator.

Repair
------

Each instance has a live state, readable in ``LIVE[i]``, and a row.

.. list-table:: Live states
   :header-rows: 1
   :widths: 20 10 70

   * - state
     - value
     - meaning
   * - NOT_RUN
     - 0
     - no result yet
   * - PASS
     - 1
     - no fail in the first pass
   * - ALLOCATED
     - 2
     - one failing row found, spare allocated, not yet re-verified
   * - REPAIRED
     - 3
     - repaired and re-verified
   * - UNREPAIRABLE
     - 4
     - a second failing row, a fail after repair, or a failed chain

A BIST run does the following:

#. Every live state becomes NOT_RUN, with row 0 and its timeout flag clear.
   The chain is loaded with every enable off, checked and updated, so no
   repair left from an earlier run or from power-up hides a fault. A chain
   check failure here makes every instance UNREPAIRABLE and the run
   completes at once as in the last step.
#. First pass over every instance. The first failing row of an instance is
   allocated the spare (ALLOCATED with that row). Further fails in that row
   change nothing. A fail in another row makes the instance UNREPAIRABLE and
   it leaves the rest of the pass. It may still be selected for operations
   issued up to n + 2 cycles after the failing read, where n is the number of
   instances that read selected. Once every instance has left a pass, the rest
   of it selects none, and its length is free. Instances still NOT_RUN at the
   end become PASS.
#. If any instance is ALLOCATED, the chain is loaded with the enable and row
   of every ALLOCATED instance (others off), checked and updated. A chain check
   failure makes every ALLOCATED instance UNREPAIRABLE.
#. The ALLOCATED instances run the whole program again as one group. A clean
   re-run makes them REPAIRED. Any fail in it, including one in the spare row,
   makes the failing instance UNREPAIRABLE.
#. The run completes: the record is written from the live states and rows,
   and the done interrupt is set, with the unrepairable interrupt if any
   instance is UNREPAIRABLE.

The row of a live state is the allocated row. It is 0 while no row has been
allocated in the run, and an instance that becomes UNREPAIRABLE keeps the row
it had.

The repair record ``RECORD[i]`` holds a state and a row per instance. It is
written from the live state only when a run completes, and firmware or the
tester may write it while the sequencer does not run.

A reload first makes every live state NOT_RUN, with row 0 and its timeout
flag clear, as a BIST run does, so no state left from an earlier wake counts
as final if the watchdog expires before the copy. It then takes the record as
final. If every entry is PASS, REPAIRED or
UNREPAIRABLE, and the row of every REPAIRED entry is below the instance's
number of rows, the chain is loaded with the REPAIRED entries enabled,
checked and updated, the record is copied into the live states, and the done
interrupt is set. If an entry is invalid, or the chain check fails, nothing is
copied, no update pulse is given, ``SEQ_STATUS[8]`` is set and a BIST run is
made instead. A good reload sets only the done interrupt and leaves the record
as it was.

Boot and power sequencing
-------------------------

The sequencer waits for ``i_wake_req`` high with ``i_pwr_good`` high, then
makes a BIST run, or a reload when the boot mode in ``BOOT_CTRL`` is 1.
``o_mem_ready`` rises only when every live state is PASS, REPAIRED or
UNREPAIRABLE and the march and chain engines are idle, and ``o_wake_ack`` rises
with it. The wake handshake is four-phase: ``i_wake_req`` rises,
``o_wake_ack`` rises, ``i_wake_req`` falls, ``o_wake_ack`` falls.

When ``i_wake_req`` falls or ``i_pwr_good`` drops, within 64 cycles of the
change at the synchronizer input the march, chain and commit engines stop with
no chain or segment update pulse, every test bus select falls,
``o_mem_ready`` and ``o_wake_ack`` fall, and unfinished instances (NOT_RUN or
ALLOCATED) return to NOT_RUN with row 0 and the timeout flag clear. The record
is not written. An update pulse or a record write that falls in the cycles
before the request has passed the synchronizer (at most 3 cycles after the
change) is given, because the hub cannot see the request yet. ``SEQ_STATUS[4]`` stays set
while the sequencer is stopping. ``SEQ_STATUS`` bits 6 to 8 are cleared when a
wake or the start bit begins a run or reload, and hold until then.

A watchdog counts the cycles of a BIST run or reload and expires after
2^n cycles, with n from ``BOOT_CTRL``. It starts with the wake or the start
bit, and a reload that falls back to a BIST run keeps counting. A final
state keeps its timeout flag until the next run or reload clears it. On expiry the same stop is taken,
unfinished instances become UNREPAIRABLE with their timeout flag set, the
watchdog interrupt is raised, and ``o_mem_ready`` rises as for a completed
run. The record is not written.

Writing 1 to the start bit of ``BOOT_CTRL`` while memory is ready starts a
BIST run. ``o_mem_ready`` falls for its duration and ``o_wake_ack`` stays
high. The start bit is ignored at any other time.

The boot of 8 instances of 2,048 x 32 bits finishes within 174,032 cycles from
``i_wake_req`` rising to ``o_mem_ready`` rising with the reset program and one
background, whatever the number of repaired instances.

Interrupts
----------

``IRQ_STATUS`` bits are set by events and cleared by writing 1. Done is set
when a BIST run or reload completes, unrepairable when a run completes with an
UNREPAIRABLE instance, watchdog on expiry, chain check on a chain check
failure, and link error on any CRC error, stomped packet or framing error on either port.

Logic BIST companion
--------------------

The companion ``sbr_lbist`` tests the scan logic of a domain. It is placed
beside the hub in the always-on supply of each domain that has scan logic, on
the hub's clock and reset, and is reached only through two of the hub's
segments: a control segment that holds its control register and a data
segment that carries compressed scan data. The test pins, the link and the
command set are those of the hub.

It has two modes. In logic BIST mode it loads the domain's scan chains from an
on-chip pseudo-random generator, applies at-speed launch and capture pulses
and compacts the chain outputs into a signature, for a programmed number of
patterns, with no tester traffic during the run. In compressed scan mode the
tester's patterns arrive through SHIFT_LOAD and SHIFT_COMMIT to the data
segment, are expanded on chip into every chain at once, and the compacted
chain outputs return in the same commit's capture data, read with SHIFT_READ.

Constants, codes and field positions appear by name in the package
``sbr_lbist_pkg``.

Companion ports
~~~~~~~~~~~~~~~

The one parameter is ``NUM_CHAINS``, 1 to 64, default 32.

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 58

   * - port
     - dir
     - width
     - function
   * - ``i_clk``
     - in
     - 1
     - the hub's clock
   * - ``i_rst_n``
     - in
     - 1
     - the hub's synchronous active-low reset
   * - ``i_pwr_good``, ``i_wake_req``
     - in
     - 1
     - the domain's power state, asynchronous, each through a two-flop synchronizer of the companion
   * - ``i_ctl_sel``
     - in
     - 1
     - the hub's select of the control segment
   * - ``i_dat_sel``
     - in
     - 1
     - the hub's select of the data segment
   * - ``i_seg_capture``, ``i_seg_shift``, ``i_seg_update``, ``i_seg_tdi``
     - in
     - 1
     - the hub's shared segment controls and scan data
   * - ``o_ctl_tdo``
     - out
     - 1
     - control segment output, to the hub's ``i_seg_tdo`` bit of that segment
   * - ``o_dat_tdo``
     - out
     - 1
     - data segment output, to the hub's ``i_seg_tdo`` bit of that segment
   * - ``o_dat_busy``
     - out
     - 1
     - to the hub's ``i_seg_busy`` bit of the data segment
   * - ``o_test_mode``
     - out
     - 1
     - the domain is under logic test
   * - ``o_scan_en``
     - out
     - 1
     - scan enable of the domain's scan cells
   * - ``o_clk_en``
     - out
     - 1
     - enable of the domain's test clock gates
   * - ``o_chain_si``
     - out
     - NUM_CHAINS
     - scan chain inputs
   * - ``i_chain_so``
     - in
     - NUM_CHAINS
     - scan chain outputs

Every output is driven by a flip-flop. Every chain output is sampled by a
flip-flop before compaction. The hub's ``i_seg_busy`` bit of the control
segment is tied low.

A segment signal between the hub and the companion must settle within one
clock period less the clock uncertainty of 50 ps (2,033 ps at 480 MHz). The
period is split between the driving and the receiving side as given below.
The constraints of each side take the other side's share as the delay outside
the block, and the hub applies the same figures to all of its segment pins.
No segment signal may change earlier than 50 ps after the rising clock edge,
which both sides take as the minimum delay.

.. list-table::
   :header-rows: 1
   :widths: 46 14 20 20

   * - signals
     - driven by
     - driving side
     - receiving side
   * - ``o_seg_sel`` bits, ``o_seg_capture``, ``o_seg_shift``,
       ``o_seg_update``, ``o_seg_tdi`` of the hub
     - hub
     - 900 ps
     - 1,133 ps
   * - ``o_ctl_tdo``, ``o_dat_tdo``, ``o_dat_busy``
     - companion
     - 700 ps
     - 1,333 ps

The hub decodes its segment controls from its state, and the companion
decodes them again before its control register, so both sides of the first
row hold logic. The companion's segment outputs come from flip-flops, and the
hub's share of the second row covers its busy check and the staging RAM's
data input.

Domain side
~~~~~~~~~~~

In test mode the domain's scan cells are clocked from ``i_clk`` through a
latch-based clock gate at each clock root, enabled by ``o_clk_en``. A cycle in
which ``o_clk_en`` is high gives one rising edge at its end. On that edge a
scan cell takes its scan input while ``o_scan_en`` is high and its functional
input while it is low. A chain's first cell takes ``o_chain_si[i]``, each
further cell takes the cell before it, and ``i_chain_so[i]`` is the last
cell. Chains may be shorter than the chain length field. The clock gates, the
scan multiplexers and the isolation of the domain's inputs, outputs and
memories under ``o_test_mode`` belong to the domain.

A path between scan cells that needs more than one hub cycle is tested at its
own speed by the capture interval (see `Capture window`_). Compressed scan
shifts the chains at the hub clock, so it needs scan paths that shift at
480 MHz. Logic BIST can shift at a lower rate.

Every fall of ``o_test_mode``, whether by EXIT, a power abort or a reset of the
companion, must hold the domain's own reset until the domain's next wake,
because its flip-flops still hold scan data. This rule belongs to the domain.

Control register
~~~~~~~~~~~~~~~~

The control segment is a 40-bit shift register. On a rising edge with
``i_ctl_sel`` high it loads its capture value when ``i_seg_capture`` is high,
shifts when ``i_seg_shift`` is high, taking ``i_seg_tdi`` into bit 39 while
bit 0 leaves, and acts on its contents when ``i_seg_update`` is high.
``o_ctl_tdo`` is bit 0. A commit of 40 bits therefore leaves bank bit k in
register bit k, and returns the captured bit k as bank bit k.

.. list-table:: Control register, as shifted in
   :header-rows: 1
   :widths: 16 84

   * - bits
     - field
   * - 31:0
     - value
   * - 35:32
     - field number
   * - 38:36
     - op
   * - 39
     - ignored

.. list-table:: Control register, as captured
   :header-rows: 1
   :widths: 16 84

   * - bits
     - field
   * - 31:0
     - value of the read field, zero above its width
   * - 34:32
     - state
   * - 38:35
     - result of the last op other than NOP
   * - 39
     - length error flag

Every update makes its field number the read field, whatever its op, so the
next capture returns that field. One commit therefore acts and reads back the
field named by the commit before it. Reset makes SEED the read field.

.. list-table:: Ops
   :header-rows: 1
   :widths: 18 8 74

   * - op
     - value
     - action
   * - NOP
     - 0
     - nothing but the read field; the result stays as it was
   * - WRITE
     - 1
     - writes the value into the field
   * - START_BIST
     - 2
     - starts a logic BIST run
   * - START_SCAN
     - 3
     - enters compressed scan mode
   * - STOP
     - 4
     - ends a run or compressed mode, keeping test mode
   * - EXIT
     - 5
     - leaves test mode
   * - unassigned
     - 6, 7
     - nothing, result BAD_OP

.. list-table:: Fields
   :header-rows: 1
   :widths: 6 18 14 12 50

   * - no.
     - field
     - legal values
     - reset
     - meaning
   * - 0
     - SEED
     - nonzero
     - 1
     - generator start value of a logic BIST run
   * - 1
     - PATTERNS
     - 1 to 65,535
     - 1
     - patterns P of a logic BIST run
   * - 2
     - LENGTH
     - 1 to 4,096
     - 32
     - chain length L, the longest chain
   * - 3
     - PULSES
     - 1 to 4
     - 2
     - clock pulses N of a capture window
   * - 4
     - INTERVAL
     - 1, 2, 4, 8
     - 1
     - hub cycles I from one capture pulse to the next
   * - 5
     - SETTLE
     - 0 to 7
     - 1
     - scan enable settle cycles S
   * - 6
     - RATE
     - 1, 2, 4, 8
     - 1
     - hub cycles R from one shift to the next in logic BIST mode
   * - 7
     - WARMUP
     - 0 to 255
     - 32
     - warm-up shifts W of a compressed pattern
   * - 8
     - MASK_LO
     - bits 0 to ``NUM_CHAINS - 1``
     - 0
     - bit i set masks chain i
   * - 9
     - MASK_HI
     - bits 0 to ``NUM_CHAINS - 33``
     - 0
     - bit i set masks chain 32 + i; present only when ``NUM_CHAINS`` is above 32
   * - 10
     - SIGNATURE
     - read only
     - 0
     - the MISR
   * - 11
     - PATTERN_COUNT
     - read only
     - 0
     - capture windows completed since the last start, 16 bits, wrapping from 65,535 to 0
   * - 12
     - STATUS
     - read only
     - 0
     - bits 7:0 as capture bits 39:32, bits 28:16 the shift count of the last data commit

Fields read back as written, with PULSES, INTERVAL and RATE as the values
above (not encoded). Field numbers 13 to 15, and MASK_HI when ``NUM_CHAINS``
is 32 or less, are absent and read as zero. A WRITE of a value outside the
legal values, or of a set mask bit for a chain that does not exist, or to a
read-only or absent field, changes nothing and gives the result RANGE.

.. list-table:: States
   :header-rows: 1
   :widths: 16 8 76

   * - state
     - value
     - meaning
   * - IDLE
     - 0
     - not in test mode; after reset and after EXIT
   * - BIST
     - 1
     - a logic BIST run outside its capture windows
   * - WINDOW
     - 2
     - a capture window, in either mode
   * - SCAN
     - 3
     - compressed scan mode outside a capture window
   * - DONE
     - 4
     - a logic BIST run completed; test mode held
   * - STOPPED
     - 5
     - a run or compressed mode ended by STOP; test mode held
   * - ABORTED
     - 6
     - test mode dropped by a fall of a power input

.. list-table:: Results
   :header-rows: 1
   :widths: 16 8 76

   * - result
     - value
     - meaning
   * - NONE
     - 0
     - no op other than NOP since reset
   * - OK
     - 1
     - the op was taken
   * - BUSY
     - 2
     - WRITE or a start refused in BIST, WINDOW or SCAN
   * - NO_POWER
     - 3
     - WRITE or a start refused while the domain is not awake
   * - RANGE
     - 4
     - WRITE refused for its value or field
   * - LENGTH
     - 5
     - START_SCAN refused because W + L + D is above 4,096
   * - BAD_OP
     - 6
     - unassigned op

The domain is awake while the synchronized ``i_pwr_good`` and ``i_wake_req``
are both high. A WRITE or a start is checked in this order: BUSY in BIST,
WINDOW or SCAN; NO_POWER while the domain is not awake; then RANGE for a
WRITE and LENGTH for a START_SCAN. A refused op changes nothing but the
result and the read field. STOP and EXIT are always taken. NOP changes
nothing, so a status read never disturbs a run or the configuration.

.. list-table:: Op by state
   :header-rows: 1
   :widths: 16 28 28 28

   * - op
     - IDLE, DONE, STOPPED, ABORTED
     - BIST, WINDOW
     - SCAN
   * - WRITE
     - written (awake)
     - BUSY
     - BUSY
   * - START_BIST
     - run starts (awake)
     - BUSY
     - BUSY
   * - START_SCAN
     - compressed mode (awake, length legal)
     - BUSY
     - BUSY
   * - STOP
     - no change, OK
     - STOPPED
     - STOPPED
   * - EXIT
     - IDLE, OK
     - IDLE
     - IDLE

The length error flag is set when a data commit's shift count differs from
W + L + D, and cleared by a start and by EXIT.

An op acts at the edge that ends its update cycle, called cycle v below, and
its effects on the outputs are seen from cycle v + 1.

Generator and phase shifter
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The generator G is a 32-bit linear feedback register in internal XOR form with
the primitive polynomial x^32 + x^22 + x^2 + x + 1. One step is

``G' = (G << 1) ^ (G[31] ? 32'h0040_0007 : 0) ^ (b ? 32'h0101_0101 : 0)``

where b is the tester's bit in compressed mode (injected at bits 0, 8, 16 and
24) and 0 in logic BIST mode. START_BIST loads SEED into G. In compressed mode
the capture pulse of a data commit clears G.

The phase shifter drives chain i from three generator bits. In every cycle of
test mode, ``o_chain_si[i]`` holds the XOR of the three bits of G named for
chain i in the table below, as G stood in the cycle before, and it is low
outside test mode. Within the first 65,536 steps no chain's sequence is a
shifted copy of another's. The table was drawn by ``rtl/gen/sbr_lbist_taps.py``,
which also writes it into ``sbr_lbist_pkg``.

.. include:: lbist_taps.rst

A step of G requested in cycle t reaches the chains in cycle t + 2: that cycle
has ``o_clk_en`` high and ``o_chain_si`` equal to the phase shifter of the
stepped G.

Compactor and MISR
~~~~~~~~~~~~~~~~~~

Chain outputs are sampled into flip-flops at every edge. Chain i is masked
when its bit is set in MASK_LO (i below 32) or MASK_HI (i from 32); a masked
chain counts as 0. In the cycle after a chain shift the sampled outputs are
those shifted out by it.

The MISR M is a 32-bit register in internal XOR form with the same polynomial.
For each chain shift with the MISR on it takes one step

``M' = (M << 1) ^ (M[31] ? 32'h0040_0007 : 0) ^ D``

where bit j of D is the XOR of the masked outputs of chains i with
i mod 32 = j. Chains 32 to 63 therefore fold onto bits 0 to 31. START_BIST
clears M. M holds otherwise, and is read as SIGNATURE.

``o_dat_tdo`` is the XOR of the masked chain outputs as sampled one cycle
before, so a bit shifted out of the chains by a chain shift in cycle t is
seen at ``o_dat_tdo`` in cycle t + 2.

Logic BIST run
~~~~~~~~~~~~~~

START_BIST raises ``o_test_mode`` and ``o_scan_en`` in cycle v + 1, loads SEED
into G, clears M and PATTERN_COUNT and enters BIST. The run is P + 1 groups of
L chain shifts with P capture windows between them. Group 0 is the first load
and runs with the MISR off, because the chains hold unknown values. Groups 1
to P run with the MISR on, and each unloads the responses of the window before
it while it loads the next pattern. The generator steps once for each chain
shift, and chain shift m of the run (m from 0) takes the phase shifter of G
after m + 1 steps from SEED.

The chain shifts of group p are the cycles ``c_p + kR`` for k from 0 to L - 1,
where

- ``c_0 = v + 3``,
- ``c_(p+1) = c_p + (L - 1)R + 2S + (N - 1)I + 5``.

The capture window after group p starts in cycle ``c_p + (L - 1)R + 1``.
After the last chain shift of group P, in cycle ``e = c_P + (L - 1)R``,
``o_scan_en`` falls in cycle e + 1 and the state is DONE from cycle e + 2,
with the final signature. ``o_test_mode`` stays high. The run therefore takes

``T = (P + 1)(L - 1)R + P(2S + (N - 1)I + 5) + 5``

cycles from v to the first cycle of DONE. The signature does not depend on R.

Capture window
~~~~~~~~~~~~~~

A capture window starting in cycle a runs as follows, with S the settle
cycles, N the pulses and I the interval:

#. Cycle a: ``o_scan_en`` falls, ``o_clk_en`` is low.
#. Cycles a + 1 to a + S: settle, clock stopped.
#. Cycles ``a + 1 + S + kI`` for k from 0 to N - 1: ``o_clk_en`` high for one
   cycle; low in every other cycle of the window.
#. The S cycles after the last pulse: settle, clock stopped.
#. Cycle ``r = a + 2S + (N - 1)I + 2``: ``o_scan_en`` rises, ``o_clk_en`` low.

The window lasts from a to r, and the state reads WINDOW in those cycles.
PATTERN_COUNT includes the window from cycle r + 1. A STOP, EXIT or power
abort that acts in cycle r still counts the window. Launch and capture therefore come
I hub cycles apart, and ``o_scan_en`` never changes in a cycle in which
``o_clk_en`` is high. With N = 1 the one pulse follows the last shift by
S + 2 cycles or more and tests no path at speed.

Compressed scan
~~~~~~~~~~~~~~~

START_SCAN checks W + L + D against 4,096, where D = 4 is the companion's
pipeline depth. If the sum is larger the op is refused with the result LENGTH.
Otherwise it raises ``o_test_mode`` and ``o_scan_en`` in cycle v + 1, clears
PATTERN_COUNT, the length error flag and the shift count, and enters SCAN,
which opens the data segment. G and the chains keep their contents.

Each pattern is one commit to the data segment with capture requested and a
length of n = W + L + D. Its capture pulse clears G and the shift count. Let
``t_k`` be the cycle of its shift k (k from 0 to n - 1), with tester bit
``b_k`` on ``i_seg_tdi``. Then:

- Each shift steps G with ``b_k`` injected, so ``G_0 = 0`` and
  ``G_(k+1) = step(G_k, b_k)``.
- Shifts 0 to W - 1 are the warm-up. The chains hold.
- Shift k from W on is chain shift j = k - W, in cycle ``t_k + 2``, with
  chain input i equal to the phase shifter of ``G_(k+1)`` for chain i.
- The bit the hub samples in shift k (bank bit k) is the compacted output of
  chain shift k - W - D when k is W + D or more. Bank bits 0 to W + D - 1
  carry no response and their values are not specified.

A commit of exactly W + L + D bits therefore gives L + D chain shifts. A chain
of length l keeps the inputs of chain shifts L + D - l to L + D - 1, so the
first D inputs of a full-length chain fall out again, and chain shift j for
j below l shifts out the response captured in that chain's cell l - 1 - j
(counting from the scan input). Every scan cell's response appears exactly
once in bank bits W + D to W + L + D - 1. For a shorter chain the bank bits
after its responses carry its own inputs from the start of the load.

The data commit's update pulse in cycle u starts a capture window in cycle
a = u + 2, after the last chain shift, which the hub's commit engine places
in cycle u + 1. The window captures the pattern just loaded. The captured
bank of a data commit therefore holds the responses of the pattern before it,
and the first pattern after START_SCAN returns none. A last commit of W + L + D
bits whose stimulus is ignored unloads the responses of the last pattern.

The companion counts the shifts of each data commit and compares the count
with W + L + D at its update pulse. A different count sets the length error
flag. The window is taken all the same. STATUS bits 28:16 hold the count of
the last data commit until the next data commit begins with its capture pulse
or, without capture, its first shift.

A data commit without capture requested is taken the same way, except that
G is not cleared. Its warm-up and shift count start at its first shift.

Data segment busy
~~~~~~~~~~~~~~~~~

``o_dat_busy`` is high from the first rising edge with ``i_rst_n`` low, through
reset and in every state other than SCAN, and in SCAN from the cycle after a
data commit's update pulse (u + 1) through the last cycle of its capture
window (r). It falls in cycle v + 1 of a START_SCAN. The hub decides a commit no earlier than the cycle after
the previous commit's update pulse, so a data commit can never shift the
chains during a window or outside compressed mode. The companion ignores the
data segment's controls while ``o_dat_busy`` is high. The hub runs one commit
at a time, so nothing reaches the control segment during a data commit,
though a control commit can meet a data commit's window.

Stop, power and reset
~~~~~~~~~~~~~~~~~~~~~

STOP in BIST, WINDOW or SCAN drops ``o_clk_en`` and ``o_scan_en`` from
cycle v + 1, takes no further chain shift and enters STOPPED with
``o_test_mode`` held. EXIT in any state drops ``o_test_mode``,
``o_scan_en`` and ``o_clk_en`` from cycle v + 1, takes no further chain shift
and enters IDLE. ``o_chain_si`` is low from the same cycle. After a STOP, an
EXIT or a power abort the signature holds the steps of every chain shift that
reached the domain up to the cycle of the op or abort. G takes no step in
that cycle or after it, so neither a logic BIST step requested in that cycle
nor a data shift in it is taken.

When the domain is not awake while ``o_test_mode`` is high, whatever the state,
the companion takes the same stop as EXIT and enters ABORTED. An EXIT in the
same cycle as an abort wins, and the state is IDLE. SIGNATURE and
PATTERN_COUNT hold their values. A start is refused while the domain is not
awake, so a fall of a power input in IDLE changes nothing.

Each power input passes two synchronizer stages. Let edge k be the first
rising edge of ``i_clk`` that samples a fallen ``i_pwr_good`` or
``i_wake_req`` into the first stage. The second stage takes it at edge k + 1,
so the domain is not awake in cycle a, the cycle that begins at edge k + 1,
and the abort acts in cycle a as an op acts in cycle v: G takes no step and
no data shift is taken in cycle a, a chain shift already at the pins in cycle
a still reaches the domain, and ``o_test_mode``, ``o_scan_en``,
``o_clk_en`` and ``o_chain_si`` are low and the state is ABORTED from cycle
a + 1, which begins at edge k + 2. The data segment ignores a capture, a
shift or an update in cycle a, as it does while busy, so an update in that
cycle neither checks the shift count nor starts a window. A fall within the setup time of edge k may
be sampled at edge k + 1 instead, which moves cycle a one cycle later. Every
output toward the domain is therefore low at most four edges after the fall,
well within the 64 cycles that the domain may assume. Testbenches change the
power inputs away from clock edges, so edge k is the first rising edge after
the fall.

Reset drives every output low except ``o_dat_busy``, which is high, from the
first rising edge with ``i_rst_n`` low. It clears the state to IDLE, the
result to NONE, G, M and PATTERN_COUNT to 0, the control shift register and
the length error flag to 0, makes SEED the read field, and returns the
configuration to its reset values. The data segment therefore refuses a
commit while the logic behind it is in reset and until compressed mode is
entered.

A control-segment capture, shift or update in the first cycle after reset (see
`Clocking and reset`_) is taken. An update in that cycle acts on the cleared
shift register, which holds NOP with field SEED, so it changes nothing and leaves SEED the read field. A
capture in that cycle loads state IDLE, result NONE, a clear length error
flag and the reset value of SEED. A shift in that cycle is the first shift of
a commit, so a WRITE whose first shift falls there is taken at its update.
