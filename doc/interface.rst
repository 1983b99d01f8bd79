=======================================
Coalinga-FC2 Interface Specification
=======================================

1 Design
========

Coalinga-FC2 is the Class 3 exchange and sequence engine of one storage-array
target port. It sits between the port MAC and host memory. Every received frame
is classified, checked against the login of its source, matched to an
exchange and a sequence, and its payload is placed in host memory at the base
of the exchange's buffer plus its relative offset. Frames that the engine does
not handle, and frames of exchanges with no posted buffer, are written to an
unsolicited ring for firmware. Results reach the host as entries of a
completion ring. Outbound sequences are segmented at the peer's negotiated
frame size and interleaved across exchanges.

The block runs on one clock (``clk``, 320 MHz) with one synchronous active-high
reset (``rst``). Host memory is reached through one AXI4 manager port with
256-bit data, and software programs the block through an APB subordinate.

This document is the specification from which the block is verified. Fields
and encodings named here are defined once, in the shared include
``cfx_defs.vh`` of the RTL and in the C register header ``cfx_regs.h``, and
both carry the values of the tables below.

2 Build Parameters
==================

The block is built at one default size. The parameters of ``cfx_top`` below can
be changed for tests, within the tested range.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``EXCH_LOG2``
     - 12
     - 8 to 12
     - log2 of the exchange count (256 to 4,096)
   * - ``LOGIN_LOG2``
     - 9
     - 4 to 9
     - log2 of the login slot count (16 to 512)
   * - ``MAX_PAYLOAD``
     - 2112
     - 256 to 2112, multiple of 4
     - largest frame payload in bytes
   * - (derived) sequences
     - 1,024
     - exchanges / 4, at least 64
     - open sequence status blocks
   * - (fixed) scatter entries
     - 8,192
     - 
     - page entries of the scatter table

3 Clock, Reset and Initialisation
=================================

The block has one clock domain, so a reset of that domain resets the whole
block. While ``rst`` is asserted every port is idle: ``s_rx_ready``,
``m_tx_valid``, every AXI valid and ready, ``s_apb_pready`` and ``irq`` are
low. Registers take their reset values.

After ``rst`` is released the block initialises the RAMs that hold valid bits
(exchange status blocks, tag table, login index and timer wheel). This takes
at most 4,200 cycles at the default build. During initialisation
``s_rx_ready`` stays low and the command ring is not fetched. Login commands
wait only until the login table is initialised (``LOGINS/2`` cycles, 256 at
the default build), so an install, re-login or remove written in the first
cycles after reset is executed and can finish before ``INIT_DONE``.
``STATUS.INIT_DONE`` is set when initialisation has finished. The APB port is
served from the first cycle after reset, so software can poll
``STATUS`` and write configuration.

The AXI subordinate must be reset with the block. A response that was
outstanding when ``rst`` was asserted is never expected afterwards.

4 Ports
=======

4.1 Clock and reset
-------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 320 MHz
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high
   * - ``irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_MASK`` non-zero

4.2 MAC receive
---------------

A frame is one header transfer followed by zero or more payload transfers on a
valid/ready stream. A transfer takes place in a cycle where ``s_rx_valid`` and
``s_rx_ready`` are both high. The last transfer of a frame has ``s_rx_last``
set, so a frame without payload is a header transfer with ``s_rx_last`` set.
Once ``s_rx_valid`` is high it stays high, with all inputs stable, until the
transfer takes place.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_rx_valid``
     - in
     - 1
     - transfer valid
   * - ``s_rx_ready``
     - out
     - 1
     - engine accepts the transfer
   * - ``s_rx_header``
     - in
     - 1
     - this transfer is the header transfer of a frame
   * - ``s_rx_r_ctl``
     - in
     - 8
     - R_CTL (header transfers)
   * - ``s_rx_d_id``
     - in
     - 24
     - D_ID
   * - ``s_rx_cs_ctl``
     - in
     - 8
     - CS_CTL
   * - ``s_rx_s_id``
     - in
     - 24
     - S_ID
   * - ``s_rx_type``
     - in
     - 8
     - TYPE
   * - ``s_rx_f_ctl``
     - in
     - 24
     - F_CTL as received
   * - ``s_rx_seq_id``
     - in
     - 8
     - SEQ_ID
   * - ``s_rx_df_ctl``
     - in
     - 8
     - DF_CTL
   * - ``s_rx_seq_cnt``
     - in
     - 16
     - SEQ_CNT
   * - ``s_rx_ox_id``
     - in
     - 16
     - OX_ID
   * - ``s_rx_rx_id``
     - in
     - 16
     - RX_ID
   * - ``s_rx_parameter``
     - in
     - 32
     - Parameter (relative offset when present)
   * - ``s_rx_flags``
     - in
     - 11
     - decoded F_CTL flags, table 4.2.1
   * - ``s_rx_sof_initiate``
     - in
     - 1
     - the frame began with SOFi3 (first frame of a sequence)
   * - ``s_rx_data``
     - in
     - 256
     - payload, first byte in bits 7:0
   * - ``s_rx_bytes``
     - in
     - 6
     - valid bytes of a last payload beat, 1 to 32; 32 on other payload beats
   * - ``s_rx_last``
     - in
     - 1
     - last transfer of the frame
   * - ``s_rx_crc_good``
     - in
     - 1
     - CRC and delimiters of the frame were good (last transfer only)

The decoded F_CTL flags are listed below. Each is a copy of an F_CTL bit,
given so that the engine needs no decoding of its own.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - F_CTL bit
   * - 0
     - exchange context (1 = sent by the exchange responder)
     - 23
   * - 1
     - sequence context
     - 22
   * - 2
     - first sequence
     - 21
   * - 3
     - last sequence
     - 20
   * - 4
     - end of sequence
     - 19
   * - 5
     - sequence initiative transferred
     - 16
   * - 6
     - relative offset present
     - 3
   * - 8:7
     - abort sequence condition
     - 5:4
   * - 10:9
     - fill bytes
     - 1:0

The payload length of a frame is 32 times the number of payload beats before
the last, plus ``s_rx_bytes`` of the last. The fill bytes named by the F_CTL
flags are the last bytes of that payload and are never placed. The data length
of a frame is its payload length less its fill bytes.

4.3 MAC transmit
----------------

The transmit stream has the form of the receive stream, driven by the engine.
A frame is one header transfer followed by zero or more payload transfers, and
a transfer takes place in a cycle where ``m_tx_valid`` and ``m_tx_ready`` are
both high. Once ``m_tx_valid`` is high it stays high, with all outputs stable,
until the transfer takes place. The MAC may hold ``m_tx_ready`` low on any
transfer. There is no CRC flag, because the MAC computes the CRC.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_tx_valid``
     - out
     - 1
     - transfer valid
   * - ``m_tx_ready``
     - in
     - 1
     - MAC accepts the transfer
   * - ``m_tx_header``
     - out
     - 1
     - this transfer is the header transfer of a frame
   * - ``m_tx_r_ctl``
     - out
     - 8
     - R_CTL (header transfers)
   * - ``m_tx_d_id``
     - out
     - 24
     - D_ID
   * - ``m_tx_cs_ctl``
     - out
     - 8
     - CS_CTL
   * - ``m_tx_s_id``
     - out
     - 24
     - S_ID
   * - ``m_tx_type``
     - out
     - 8
     - TYPE
   * - ``m_tx_f_ctl``
     - out
     - 24
     - F_CTL
   * - ``m_tx_seq_id``
     - out
     - 8
     - SEQ_ID
   * - ``m_tx_df_ctl``
     - out
     - 8
     - DF_CTL
   * - ``m_tx_seq_cnt``
     - out
     - 16
     - SEQ_CNT
   * - ``m_tx_ox_id``
     - out
     - 16
     - OX_ID
   * - ``m_tx_rx_id``
     - out
     - 16
     - RX_ID
   * - ``m_tx_parameter``
     - out
     - 32
     - Parameter
   * - ``m_tx_flags``
     - out
     - 11
     - ``m_tx_f_ctl`` decoded as in table 4.2.1
   * - ``m_tx_sof_initiate``
     - out
     - 1
     - the frame is the first frame of a sequence (SOFi3)
   * - ``m_tx_data``
     - out
     - 256
     - payload, first byte in bits 7:0
   * - ``m_tx_bytes``
     - out
     - 6
     - valid bytes of a last payload beat, 1 to 32; 32 on other payload beats
   * - ``m_tx_last``
     - out
     - 1
     - last transfer of the frame

Header fields are valid on header transfers and payload fields on payload
transfers. The payload of a frame is its data bytes followed by its fill bytes,
which are zero, so ``m_tx_bytes`` of the last beat counts the fill. A frame
without payload is a header transfer with ``m_tx_last`` set.

Frames come from the two transmit commands of section 11.1. A
``SEND_SEQUENCE`` sends the L bytes at its host address as one sequence of the
exchange named by its RX_ID. The segment size is the smaller of ``RX_SIZE`` of
the exchange's login, rounded down to a multiple of 4, and ``MAX_PAYLOAD``.
Every frame but the last carries one segment, and the last carries the rest,
1 byte to one segment, so only the last frame can need fill bytes. The frames carry
the header fields listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - R_CTL, TYPE, DF_CTL
     - from the command
   * - D_ID
     - the S_ID of the exchange (the peer's N_Port ID)
   * - S_ID
     - ``PORT_ID``
   * - CS_CTL
     - 0
   * - SEQ_ID
     - the SEQ_ID of the exchange's previous transmitted sequence plus one, wrapping from FFh to 00h; the first transmitted sequence of an exchange has 01h
   * - SEQ_CNT
     - first frame as given below, then one more per frame, wrapping from FFFFh to 0000h
   * - OX_ID
     - the OX_ID of the exchange
   * - RX_ID
     - the RX_ID of the exchange
   * - Parameter
     - with ``RO`` the Parameter base plus the byte offset of the frame's first data byte in the sequence, otherwise the Parameter base
   * - ``m_tx_sof_initiate``
     - set on the first frame

In normal SEQ_CNT mode the first frame has SEQ_CNT 0. In continuously
increasing mode it has the exchange's next SEQ_CNT (section 8.2), which is one
counter for both directions. The F_CTL bits of a ``SEND_SEQUENCE`` frame are
listed below. Every other F_CTL bit is zero.

.. list-table::
   :header-rows: 1

   * - F_CTL bit
     - Name
     - Value
   * - 23
     - exchange context
     - 1 (sent by the exchange responder)
   * - 22
     - sequence context
     - 0 (sent by the sequence initiator)
   * - 21
     - first sequence
     - ``FIRST_SEQ`` of the command, on every frame
   * - 20
     - last sequence
     - ``LAST_SEQ`` of the command, on the last frame only
   * - 19
     - end of sequence
     - 1 on the last frame only
   * - 16
     - sequence initiative transferred
     - ``SEQ_INIT`` of the command, on the last frame only
   * - 3
     - relative offset present
     - ``RO`` of the command, on every frame
   * - 1:0
     - fill bytes
     - (4 - n mod 4) mod 4 on the last frame, where n is its data length; 0 on other frames

A ``SEND_FRAME`` sends one frame with the header of its command entry as
given, except that F_CTL bits 1:0 are set to (4 - L mod 4) mod 4.
``m_tx_flags`` is decoded from the F_CTL sent, and ``m_tx_sof_initiate`` is
set. The payload is the L bytes at the command's host address and its fill.

A frame is sent only after all of its payload has been read from host memory
without an error response. Frames of up to 16 sequences are interleaved frame
by frame, in round-robin order over the sequencer slots (section 11.1). After a
frame of one slot, the next frame comes from the next slot in slot order whose
frame is ready to send, so a slot whose payload has not yet arrived is passed
over for that turn. Frames of one sequence are sent in SEQ_CNT order. At most
``CONCURRENT_SEQ`` sequences of one login send at a time, and a started
sequence beyond that sends no frame until one of them ends.

A reset ends the frame in progress without its last transfer, and the MAC
must discard such a frame. Transmit commands held in the sequencer are lost and
produce no entry, and ``TX_FRAMES`` returns to zero.

4.4 AXI manager
---------------

The AXI4 manager port carries all host memory traffic. Bursts are INCR, beats
are 32 bytes (``AxSIZE`` = 5), a burst has at most 16 beats and never crosses
a 4 KB boundary. ``AxCACHE`` is 0011 and ``AxPROT`` is 000. The IDs identify the
requester, and each requester uses one ID, so its responses return in order.

.. list-table::
   :header-rows: 1

   * - Port group
     - Signals
   * - write address
     - ``m_axi_awid[3:0] awaddr[63:0] awlen[7:0] awsize[2:0] awburst[1:0] awcache[3:0] awprot[2:0] awvalid awready``
   * - write data
     - ``m_axi_wdata[255:0] wstrb[31:0] wlast wvalid wready``
   * - write response
     - ``m_axi_bid[3:0] bresp[1:0] bvalid bready``
   * - read address
     - ``m_axi_arid[3:0] araddr[63:0] arlen[7:0] arsize[2:0] arburst[1:0] arcache[3:0] arprot[2:0] arvalid arready``
   * - read data
     - ``m_axi_rid[3:0] rdata[255:0] rresp[1:0] rlast rvalid rready``

The IDs in use are listed below.

.. list-table::
   :header-rows: 1

   * - ID
     - Write requester
     - Read requester
   * - 0
     - payload data of exchange buffers
     - command ring entries
   * - 1
     - unsolicited ring slots
     - scatter page lists
   * - 2
     - completion ring entries
     - transmit payload

Write data follows the order of the write addresses. A write response other
than OKAY on a data burst is reported in the completion of the sequence whose
data it carried (flag ``WRITE_ERROR``). A data burst whose byte strobes are
all off carries no data, and its response is reported in no completion. An
error on a data burst that no earlier result reported is also flagged in the
exchange's ``ABORTED`` or ``TERMINATED`` entry. A response error on a ring write sets
``IRQ_STATUS.AXI_ERROR``. An error on the payload of an unsolicited slot also
sets the status of its descriptor (section 11.3). A failed completion entry
write records nothing else, and ``CPL_PRODUCER`` still advances past it. A
read error on a command entry produces a ``COMMAND_ERROR`` entry with reason
``READ``. A read error on transmit payload ends the sequence or frame with
``TX_DONE`` reason 1 (section 11.2). Transmit payload is read from any byte
alignment, in bursts that follow the rules above.

4.5 APB subordinate
-------------------

The register port is APB with ``PREADY`` and ``PSLVERR``: ``s_apb_paddr[11:0]
psel penable pwrite pwdata[31:0] prdata[31:0] pready pslverr``. Accesses are
32-bit and word aligned. ``pready`` is low during reset and high in the access
phase of every other access, so every access takes two cycles. An access to an
address that is not in the register map completes with ``pslverr`` high, reads
zero and writes nothing.

4.6 Port timing
---------------

Every port is synchronous to ``clk`` at 320 MHz (3,125 ps). The logic on the
other side of a port sits on the same clock tree as the block, so port delays
are measured from the clock as it arrives at the block's own flops. The clock
insertion delay therefore enters the minimum and the maximum of every port
alike, at the slow (WC) and the fast (BC) corner of ASAP7. The neighbours keep
the budget below, and the block's own paths take the rest of the cycle.

.. list-table::
   :header-rows: 1

   * - Ports
     - Minimum
     - Maximum
     - Basis
   * - inputs
     - 20 ps
     - 781 ps (0.25 of the period)
     - a neighbour's flop may drive the port directly, and an ASAP7 flop
       takes about 29 ps from clock to output at BC; the maximum is the
       neighbour's clock-to-output and logic
   * - outputs
     - -15 ps
     - 625 ps (0.20 of the period)
     - a neighbour's flop may capture the port directly, and an ASAP7 flop
       needs about 11 ps of hold at BC; the maximum is the neighbour's logic
       and setup

An input is thus stable from 781 ps after a clock edge until 20 ps after the
next edge. An output must be stable 625 ps before a clock edge and must not
change until 15 ps after it. ``rst`` is timed as an input.

5 Frame Classification
======================

Every frame is classified at its header transfer from R_CTL, TYPE and the
exchange context flag. The engine handles only the FC-4 frames of exchanges
that a remote port originated, and passes every other frame to firmware.

.. list-table::
   :header-rows: 1

   * - Class
     - Rule
     - Handling
   * - context
     - R_CTL routing 0h (device data), TYPE equal to ``FCP_TYPE``, exchange context 0
     - D_ID filter, login check, exchange lookup, sequence checks, placement
   * - ABTS
     - R_CTL 81h, exchange context 0
     - D_ID filter, login check, exchange lookup, abort of the exchange, and the frame is also written to the unsolicited ring
   * - firmware
     - every other frame
     - written to the unsolicited ring, with no filter and no exchange state

A context or ABTS frame whose D_ID differs from ``PORT_ID`` is dropped and
counted (``D_ID``). A context or ABTS frame with OX_ID FFFFh is dropped and
counted (``OX_ID``). Firmware frames are not filtered, so fabric login replies
addressed to a port ID that is not yet programmed still reach firmware.

6 Logins
========

6.1 Login slots
---------------

The login table holds one slot per logged-in remote port. Each slot has a
valid bit, a 4-bit generation, the S_ID, the active parameter record and a
staged parameter record. The parameter record is listed below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``RX_SIZE``
     - receive data field size in bytes, 256 to 2112
   * - 19:12
     - ``CONCURRENT_SEQ``
     - open sequences allowed across all exchanges of the login, 1 to 255
   * - 23:20
     - ``OPEN_PER_EXCH``
     - open sequences allowed per exchange, 1 to 15 (the engine holds at most 2)
   * - 26:24
     - ``POLICY_MASK``
     - supported policies: bit 0 Discard Exchange, bit 1 Discard Sequence, bit 2 Process
   * - 27
     - ``RANDOM_OFFSET``
     - 1 = random relative offset, 0 = continuously increasing relative offset
   * - 28
     - ``SEQCNT_CI``
     - 1 = continuously increasing SEQ_CNT, 0 = normal
   * - 47:32
     - ``E_D_TOV``
     - error detect timeout in ticks, 1 to 32,767 (bit 47 is ignored, section 9.3)
   * - 31:29, 63:48
     - reserved
     - written as zero

6.2 Login commands
------------------

Firmware manages logins with the commands of ``LOGIN_CMD``. A command is
started by writing ``LOGIN_CMD`` with ``GO`` set, after ``LOGIN_S_ID`` and
``LOGIN_PARAM_LO/HI`` have been written. ``LOGIN_STATUS.BUSY`` is set until the
command is done. Then ``DONE`` and the error code are set, and
``IRQ_STATUS.LOGIN_DONE`` is raised. A command written while ``BUSY`` is set is
ignored, so commands are executed one at a time and in the order written, and
a command that follows a re-login or remove waits for its reclaim pass. A
command takes effect for every frame whose login check comes after it. Under
full receive traffic ``DONE`` is set at most about 50 cycles after ``GO`` for
install and stage, and at most about 50 cycles plus the reclaim pass bound of
section 9.5 (``EXCHANGES/16 + 16`` cycles, 272 at the default build) for
re-login and remove. Install reports ``SLOT`` before ``DUPLICATE`` before
``FULL``. A re-login with nothing staged is not an error: the generation
advances and the active parameters stay. Install clears the staged record.

.. list-table::
   :header-rows: 1

   * - Op
     - Command
     - Action
     - Errors
   * - 0
     - install
     - the slot becomes valid with the S_ID and parameters, the generation advances
     - ``SLOT`` (slot already valid or out of range), ``DUPLICATE`` (S_ID already installed), ``FULL`` (index set and CAM full)
   * - 1
     - stage
     - the parameters are kept as the staged record of the slot
     - ``NOT_VALID``
   * - 2
     - re-login
     - the staged parameters, if any, become active, the generation advances
     - ``NOT_VALID``
   * - 3
     - remove
     - the slot becomes invalid, its S_ID leaves the index, the generation advances
     - ``NOT_VALID``

A slot is stale for an exchange when the slot is invalid or its generation
differs from the one stored with the exchange. Every frame of an exchange whose
slot is stale is dropped and counted (``NO_LOGIN``) from the cycle after the
command is accepted. Staged parameters never change an open exchange, because
an exchange keeps a copy of the parameters it opened with.

A re-login or remove starts the reclaim pass of its slot (section 9.5), which
terminates the exchanges of the old login, and reports done only after that
pass has finished. Install starts no pass, because the slot it fills holds no
exchange of a current login: the remove that freed the slot has already
reclaimed them.

6.3 Login lookup
----------------

A context or ABTS frame finds its slot by S_ID in the login index. The index
has ``LOGINS/2`` sets of four ways and an overflow CAM of eight entries. The set
of an S_ID is the XOR of its 24 bits taken in chunks of ``LOGIN_LOG2-1`` bits,
starting at bit 0, the last chunk padded with zeros. For the default build
this is ``S_ID[7:0] ^ S_ID[15:8] ^ S_ID[23:16]``. A frame whose S_ID is not
installed is dropped and counted (``NO_LOGIN``).

7 Exchange Lookup
=================

7.1 By RX_ID
------------

A context or ABTS frame with RX_ID other than FFFFh names its exchange by
index, because RX_ID is the ESB index. The frame is dropped and counted
(``RX_ID``) when RX_ID is at or above the exchange count, the ESB is not valid,
or its S_ID or OX_ID differs from the frame's. A frame whose exchange's login
is stale is dropped and counted as ``NO_LOGIN`` (section 6.2).

7.2 By key
----------

A frame with RX_ID FFFFh looks up the key (S_ID, OX_ID) in the tag table. The
table has ``EXCHANGES/2`` sets of four ways and an overflow CAM of 16 entries.
The set of a key is the XOR of the 40-bit value ``{S_ID, OX_ID}`` taken in
chunks of ``EXCH_LOG2-1`` bits, starting at bit 0, the last chunk padded with
zeros. For the default build (11-bit chunks) this is

``key[10:0] ^ key[21:11] ^ key[32:22] ^ {4'b0, key[39:33]}``

where ``key = {S_ID, OX_ID}``. Each way holds the login slot, the login
generation, the OX_ID and the ESB index of one exchange, and the key matches a
way when the slot of the frame's S_ID and the OX_ID are equal.

.. list-table::
   :header-rows: 1

   * - Lookup result
     - First sequence flag
     - Outcome
   * - hit, login current
     - any
     - frame belongs to that exchange
   * - hit, login stale
     - set
     - the tag is replaced and a new exchange opens; the old exchange is terminated and reported once (``TERMINATED``)
   * - hit, login stale
     - clear
     - dropped, counted (``NO_LOGIN``)
   * - miss
     - set
     - a new exchange opens; RX_ID is its ESB index
   * - miss
     - clear
     - dropped, counted (``NO_EXCHANGE``)

A new exchange takes a free ESB index and a free way of its set, or a free CAM
entry when the set is full. When the set and the CAM are both full, or no ESB
index is free, the frame is dropped, counted (``REFUSED``) and reported in a
``REFUSED`` completion that carries its header. An exchange's tag is deleted
when the exchange ends (section 8.6) and on abort or close. Its ESB index is
freed only by the host's close command. The lowest free way, then the lowest
free CAM entry, is taken. A deleted way or CAM entry is free for the frames
whose key lookup comes after the delete is written to the tag table, which is
after the end pass of the deleting operation. When the last free entry of a
set or of the CAM is deleted and an open of another key needs it, the order is
free for an open whose key lookup comes before that write: the open takes the
entry or is refused.

An exchange opened by a frame exists from that frame's end pass. The open is
abandoned, and nothing but the drop counter records the frame, only when the
frame has a bad CRC, when its login became stale in its window, or when the
exchange is refused. A first frame that is rejected for its size, or that
finds the unsolicited ring full, still opens the exchange, with the loss
recorded in its sequence, so that its loss is reported exactly once. A later
frame of the same key that arrives before the opening frame's end pass has
been processed sees the exchange exactly when the opening frame opened it.

8 Sequences
===========

8.1 Open sequences
------------------

A sequence is open from its first accepted frame until it is delivered,
discarded, times out, or its exchange ends. An exchange holds at most two open
sequences, identified by SEQ_ID. A sequence held for ordered delivery
(section 9.2) counts as open. A frame that would open a sequence is dropped,
counted (``LIMIT``) and reported (``LIMIT``) when the exchange already has its
limit of open sequences (the smaller of two and ``OPEN_PER_EXCH``), when the
login already has ``CONCURRENT_SEQ`` open sequences, or when no sequence
status block is free. When the frame would also open its exchange, the
exchange is refused (``REFUSED``, reason ``NO_SEQUENCE``).

Every frame that would open a sequence is checked against these limits,
single-frame sequences and unsolicited commands included. The check is made
at the frame's header pass, against the sequences open when the header pass
enters the context pipeline. A sequence that ends while the frame is between
its header and end pass (a close, an abort or a timeout of another exchange
of the login) does not lift a limit that the frame has already met. A refused sequence
is a loss. Its frame advances the exchange's next SEQ_CNT
as a received frame would, the policy applies (under Discard Exchange the
exchange is discarded), and the gap check against the exchange's next SEQ_CNT
is made before the limit check, so a refused frame still reports a gap before
it.

A sequence that the frame itself ends (section 8.3) gives up its place in all
three limits before the check, so the sequence that such a frame opens is
never refused at a limit. That new sequence, when it continues, takes the SSB
of the sequence that ended and is kept in its exchange's ESB until its next
frame, which is called a parked sequence. Neither the park nor the move to the
SSB changes the login's count of open sequences.

An SSB returns to the free list when its sequence ends, except under Discard
Exchange. There every open sequence that the discard ends, other than a held
one and the one whose loss caused the discard, keeps its SSB until the
exchange is aborted, closed or terminated, because the abort reads that SSB
for the highest SEQ_CNT of ``ABORTED`` (section 9.4). Such an SSB is not free
for the limit check above.

8.2 Start of a sequence
-----------------------

A frame with ``s_rx_sof_initiate`` set starts a new sequence. When its SEQ_ID
is already open, it is a copy of that sequence's first frame and is dropped
(``DUPLICATE``) in normal mode, where every first frame has SEQ_CNT 0. In
continuously increasing mode it is such a copy when its SEQ_CNT is behind the
expected value of that sequence. Otherwise the open sequence of that SEQ_ID
has lost its tail and ends as section 8.3 gives, and the frame starts the new
sequence. A frame of a SEQ_ID that has no open sequence and that arrives
without the flag opens the sequence, with its first frames counted as lost
(reason ``FIRST_MISSING``).

Each of the two sequence places of an exchange keeps the record of the
sequence that ended in it (its SEQ_ID and next SEQ_CNT) until a new sequence
takes the place, and the older record is replaced first. A frame with a
recorded SEQ_ID is a stale frame of the ended sequence, and is dropped and
counted (``STALE``), unless it carries the start flag. In continuously
increasing mode a frame behind the exchange's next SEQ_CNT that matches no
open sequence is also stale.

The exchange's next SEQ_CNT is one more than the highest SEQ_CNT counted as
received on the exchange: accepted and rejected frames, frames dropped because
their sequence is discarding, and frames refused at a limit. The highest value
is kept as frames are counted, and a SEQ_CNT ahead of it (section 8.3) replaces
it, so a run of gaps can carry it around the counter range. A refused frame
therefore moves it even while another sequence of the exchange is open, and a
later frame of another SEQ_ID behind it is stale. Frames dropped because their
exchange is discarding, aborting or ended are not counted, so under Discard
Exchange the value stays at the frames counted until the exchange was
discarded. A counted frame whose SEQ_CNT is not ahead of the highest value
leaves the value, and so does the end of that frame's sequence. The end of a
transmit sequence sets the value (section 11.2), and received frames and the
timeout of a sequence (section 9.3) move it only forward from there.

An exchange also keeps one refused SEQ_ID (section 8.1). A later frame of that
SEQ_ID without the start flag belongs to the refused sequence. It is never
stale, it opens the sequence with its loss already counted and reported when
the limits allow, and otherwise it is refused again without a second
``LIMIT`` entry. A flagged frame of that SEQ_ID clears the record.

8.3 SEQ_CNT
-----------

SEQ_CNT is compared in 16-bit modular arithmetic, so ``a`` is ahead of ``b``
when ``(a - b) mod 65536`` is between 1 and 32767, and behind when it is
neither equal nor ahead, so a value 32,768 away is behind. In normal mode the
first frame of every sequence has SEQ_CNT 0, and a flagged frame that opens a
sequence at a higher SEQ_CNT reports SEQ_CNTs 0 to one below its own as a gap
(``GAP``), not as first frames missing, and the sequence's first SEQ_CNT is 0.
In continuously increasing mode the
first frame of a sequence has one more than the last SEQ_CNT of the exchange,
wrapping from FFFFh to 0000h, and the first sequence of an exchange starts at 0.

.. list-table::
   :header-rows: 1

   * - Frame SEQ_CNT against expected
     - Outcome
   * - equal
     - in order, the expected value advances by one
   * - ahead
     - the frames between are lost (``GAP``); the frame is accepted and the expected value moves past it
   * - behind
     - duplicate; dropped and counted (``DUPLICATE``), no error

In continuously increasing mode a frame that starts a sequence while another
sequence of its exchange is open ends that sequence with a loss, with or
without the start flag and also when no SEQ_CNT is missing. An exchange in this
mode therefore has at most one open sequence and never holds a delivery
(section 9.2). The loss runs from the open sequence's expected SEQ_CNT ``e`` to
``b - 1``. It is written in a ``LOSS`` entry (reason 1) with that sequence's
SEQ_ID, also when the sequence is discarding, and the sequence then ends under
its policy. For a flagged frame ``b`` is the frame's SEQ_CNT ``c``. For an
unflagged frame ``b`` is ``c - 1`` when ``c`` is ahead of ``e`` and ``c``
otherwise, except that a later frame of the refused SEQ_ID behind ``e``
(section 8.2) ends the open sequence with an empty range (``e`` to ``e - 1``)
and gives ``c - 1`` as its own sequence's first SEQ_CNT. The frame's own
sequence then reports ``FIRST_MISSING`` from ``b`` to ``c - 1``, except the
refused sequence, whose loss was reported when it was refused. When ``c`` is
ahead of ``e``, that sequence's ``SEQ_DELIVERED`` entry gives ``b`` as its
first SEQ_CNT. An empty range
(``b`` equal to ``e`` or to ``c``) is written with its last SEQ_CNT one below
its first. Under Discard Exchange an unflagged frame reports only its own
``FIRST_MISSING`` loss from ``e`` to ``c - 1``, and the open sequence is
discarded with the exchange.

With no open sequence, a flagged frame in continuously increasing mode is
checked against the exchange's next SEQ_CNT. A gap before it is a whole
sequence lost, reported once as a gap in a ``LOSS`` entry with the SEQ_ID of
that frame, and under Discard Exchange it discards
the exchange. One ``LOSS`` entry names a SEQ_CNT range, so it can cover the
tail of one sequence and whole sequences after it.

8.4 Relative offset
-------------------

The login's ``RANDOM_OFFSET`` bit selects the offset mode of its exchanges. A
frame with relative offset present is placed at its Parameter. A frame without
it is placed at the running byte count of its sequence.

.. list-table::
   :header-rows: 1

   * - Mode
     - Check
   * - continuously increasing
     - Parameter must equal the expected offset of the sequence (the first frame sets it); a mismatch rejects the frame (``OFFSET``), which is a loss
   * - random
     - no check; offsets may come in any order and each frame is placed at its own offset, while SEQ_CNT is still checked as in section 8.3
   * - no offset present
     - no check; the running byte count advances by the data length of every accepted frame

8.5 Accepting a frame
---------------------

A frame is accepted when its CRC is good, its payload is not longer than
``RX_SIZE`` of its login or ``MAX_PAYLOAD``, its data fits inside the posted
buffer (offset plus data length not above the buffer length) and the checks of
sections 8.1 to 8.4 pass. A frame with a bad CRC changes no state, because any
of its header fields may be corrupt; it is dropped and counted (``CRC``), and
its loss is found by the next good frame or by the timer. The login of a frame
is checked again at its end pass, so a frame whose login became stale in its
window changes nothing and is dropped (``NO_LOGIN``). A frame that is too
long or runs past its buffer is rejected (``OVERSIZE``) and its SEQ_CNT counts
as lost (``REJECTED``).

A frame of an exchange that is discarding, aborting or ended, or of a sequence
that is discarded, is dropped and counted (``DISCARD`` or ``ABORTING``) and is
never written.

8.6 Completing a sequence
-------------------------

A sequence completes when its frame with the end-of-sequence flag is accepted
and every SEQ_CNT from its first to that frame is present. When that frame
also has the last-sequence flag, the exchange ends: its tag is deleted, so a
new first-sequence frame of the same key opens a new exchange. A sequence whose
end frame arrives while a loss is recorded completes with the loss.

9 Error Policy and Delivery
===========================

9.1 Policy
----------

The policy of an exchange comes from the abort sequence condition bits of its
first frame: 00 Discard Exchange, 01 Discard Sequence, 10 Process, 11 reserved.
A reserved value, or a policy that ``POLICY_MASK`` of the login does not
include, refuses the exchange (``REFUSED``, reason ``POLICY``).

Every loss (a SEQ_CNT gap, an offset mismatch, a rejected frame, a timeout or
a frame that found the unsolicited ring full) is reported to the host exactly
once in a ``LOSS`` entry that gives its reason and SEQ_CNT range. Then the
policy decides the fate of the sequence.

.. list-table::
   :header-rows: 1

   * - Policy
     - Sequence with a loss
     - Later sequences of the exchange
   * - Process
     - delivered when it completes or times out, with the ``LOSS`` flag
     - delivered normally
   * - Discard Sequence
     - stays open and discarding until its end-of-sequence frame or its timeout, its later frames dropped, then reported ``SEQ_DISCARDED``
     - delivered normally
   * - Discard Exchange
     - reported ``SEQ_DISCARDED`` at once; the exchange is discarding, and no further loss of it is reported
     - never delivered; every frame is dropped until the host closes the exchange

Accepted bytes are placed as they arrive under every policy. A loss does not
recall bytes already written. The policy is taken from the first frame that
opens the exchange, which need not be the first frame of the first sequence,
because every frame of the first sequence carries the policy bits.

9.2 Delivery order
------------------

Delivery is the ``SEQ_DELIVERED`` entry of a sequence. Under Discard Exchange a
sequence is delivered only after every earlier sequence of the exchange has
been delivered. A sequence that completes while an earlier one is open is held
in its exchange, and is delivered right after the earlier one. When the earlier
one is discarded, the held one is discarded too. Under the other policies a
sequence is delivered when it completes.

An exchange ends, and its tag is deleted, when its last sequence completes,
even while that sequence is held. An older sequence that is still open then
ends by its timeout. The host learns that an exchange ended from the delivery
of its last sequence (flag ``EXCH_ENDED``) or from a discard, abort or
termination entry. A close that finds an open sequence reports its loss and
applies the policy before the exchange is freed. That ``LOSS`` entry has reason
4 (timeout), because the sequence ends unfinished as it would at a timeout.
Under Discard Exchange a sequence opened with its first frames missing is
reported ``SEQ_DISCARDED`` at once, and if it is refused at the limit the
exchange is discarded at the loss and no ``LIMIT`` is written.

9.3 Timeout
-----------

Every open sequence has a deadline of ``E_D_TOV`` ticks after its last
accepted frame. When the deadline passes, the sequence has a loss
(``TIMEOUT``) and the policy applies. Under Process a timed-out sequence is
delivered with the ``LOSS`` flag. An exchange with no open sequence has no
timer, so an exchange whose last sequence is lost whole ends only by an abort
or a close. Accepted frames and frames dropped because their sequence is
discarding move the deadline. A duplicate, a stale frame or a frame with a bad
CRC does not.

A tick is ``TICK_PERIOD`` cycles of the block clock. The tick counter
(``TIMER_NOW``) starts at zero after reset, advances by one at every tick and
wraps from FFFFh to 0. A tick comes when the count of cycles since the
previous tick, or since reset, reaches ``TICK_PERIOD``. A value of 1 gives a
tick every cycle. A value of 0 stops the tick and holds the count at its
start, so that after a write of N the first tick comes N cycles after the
register changes. A value written below the count of the period in progress
ends that period at once. A write takes effect within 4 cycles, so a tick
already on its way when 0 is written can still count.

The time of a sequence (``TIME``) is ``TIMER_NOW`` at the end pass of its last
accepted frame. A sequence is expired when a check finds
(``TIMER_NOW`` - ``TIME``) mod 65,536 greater than ``E_D_TOV``. Its deadline
is D = (``TIME`` + ``E_D_TOV`` + 1) mod 65,536. ``E_D_TOV`` must be 1 to
32,767, so that a deadline is never more than half the counter range ahead,
and bit 15 of the field (bit 47 of the parameter record) is ignored.

The timer wheel has 64 slots. A sequence is armed in one slot when it opens,
and it is checked when that slot comes due. Slot s comes due at every tick
where ``TIMER_NOW`` becomes a value whose low six bits equal s. The slot of an
arm is chosen from d = (D - ``TIMER_NOW``) mod 65,536, read as a signed 16-bit
number, as listed below.

.. list-table::
   :header-rows: 1

   * - Distance d
     - Slot
   * - d <= 1
     - (``TIMER_NOW`` + 2) mod 64
   * - 2 <= d <= 63
     - D mod 64
   * - d >= 64
     - (``TIMER_NOW`` + 63) mod 64, and the sequence is armed again when this slot comes due

An arm that reaches the wheel after its slot has come due is checked after
the row being read has been sent, ahead of the slots still due, so no arm
waits for its slot to come due a second time.

A check is made in two passes through the context pipeline. The first reads
the SSB to find its exchange, and the second reads the ESB and SSB and
decides. A check of a sequence that has ended, or that was armed again in
another slot since, does nothing. A check that finds the sequence not expired
arms it again in the slot for its deadline. A check that finds a frame
between its header and end pass that counts as activity of the sequence does
not time it out, and the sequence is checked again at the deadline that the
frame's end pass sets, or two ticks later if that has passed. A sequence that
ends in any other way (completed, discarded, aborted, closed or terminated) is
disarmed, so an idle engine has an empty wheel.

A frame counts as activity of every sequence whose state its header pass
read, from its header pass to its end pass, whether its end pass accepts or
drops it. That is the sequence of its SEQ_ID and, in continuously increasing
mode, the open sequence of its exchange when the frame would start a
sequence. A frame that its header pass drops for its login or its exchange
counts for no sequence. A sequence that a frame ends by starting the next one
(section 8.3) ends with that frame's loss, not by timeout.

The ``TIMEOUT`` loss of a sequence is reported within the bounds below,
counted from the end pass of its last accepted frame. Both bounds hold for
every ``TICK_PERIOD`` from 1 up.

* Never before ``E_D_TOV`` full ticks have passed.
* No later than (``E_D_TOV`` + 2) x ``TICK_PERIOD`` + 64 + 8n cycles, where n
  is the number of checks the wheel sends ahead of it, from its own slot and
  from slots that came due before it. For a sequence whose arm reaches the
  wheel after its slot came due, n counts every check the wheel sends from
  that tick until its own. The bound assumes that sequences open no faster
  than back-to-back frames of 128 bytes arrive, because faster opens can hold
  the context pipeline on the wheel's arm queue.

Checks share the context pipeline with received frames, which have priority,
and they get at least one issue slot in four. A check is sent only while fewer
than 96 completion entries are queued in the engine ahead of the completion
ring, so checks never hold received frames back behind the ring. The count of checks sent by the
wheel is read in ``TIMER_CHECKS``.

A timed-out sequence ends as follows.

.. list-table::
   :header-rows: 1

   * - Policy
     - Entries, in order
     - Exchange afterwards
   * - Process
     - ``LOSS`` (reason 4), then ``SEQ_DELIVERED`` with the ``LOSS`` flag and the SEQ_CNT range from its first frame to the last one received
     - open
   * - Discard Sequence
     - ``LOSS`` (reason 4), then ``SEQ_DISCARDED``, also for a sequence that is already discarding
     - open
   * - Discard Exchange
     - ``LOSS`` (reason 4), ``SEQ_DISCARDED``, then ``SEQ_DISCARDED`` for the other open sequence and for a held delivery
     - discarding

The ``LOSS`` entry of a timeout, as of a close (section 9.2), gives the
sequence's next expected SEQ_CNT as its first and last SEQ_CNT. The sequence
leaves the login's open-sequence count, and its place in the exchange keeps
the ended record (section 8.2), so that a late frame of it is dropped
(``STALE``). In continuously increasing mode the exchange's next SEQ_CNT moves
past the timed-out sequence, and the gap before the next flagged frame is not
reported again, unless a transmit sequence of the exchange ends in between and
sets the next SEQ_CNT (section 11.2).

9.4 Abort
---------

An ABTS frame of an exchange, or an ``ABORT_EXCHANGE`` command, marks the
exchange aborting. Every later frame of it is dropped and counted
(``ABORTING``), open sequences are closed without delivery and the tag is
deleted. Each open sequence, a parked one included, is released as at a
close. Its SSB returns to the free list, the login's count of open sequences
drops by one and its timer is disarmed. The ``ABORTED`` entry is written
after every accepted frame of the exchange has been written and its
responses have returned. For firmware's BA_ACC it gives the last delivered
SEQ_ID in its SEQ_ID field (flag ``SEQ_ID_VALID`` when one was delivered), the
SEQ_CNT following that sequence as its first SEQ_CNT and the highest SEQ_CNT
counted as received (section 8.2) as its last SEQ_CNT. An ABTS frame that
names no exchange is only written to the unsolicited ring.

The context pipeline issues the ``ABORTED`` entry when it executes the abort,
unless a transmit sequence of the exchange is active, in which case it issues
it at that sequence's end (section 13). An exchange that is terminated
(section 9.5) while it is aborting and before its ``ABORTED`` entry is issued
is reported once, by ``TERMINATED`` in place of ``ABORTED``, written when
``ABORTED`` would have been. A termination after the issue gives ``ABORTED``
and then ``TERMINATED``, also while ``ABORTED`` still waits for the write
responses of the exchange.

9.5 Termination
---------------

An exchange is terminated when its login becomes stale or when a first-sequence
frame replaces its tag. A terminated exchange is quiesced as for an abort, then
reported once in a ``TERMINATED`` entry. Its open and held sequences are
released without entries of their own, and its tag is deleted. Its ESB index
stays reserved until the host's ``CLOSE_EXCHANGE`` for it is read, so a
command queued for the old exchange never acts on a new one.

The reclaim pass visits the exchanges of a stale login after the login
command. A visit terminates the exchange only when, at that moment, the ESB
is valid, not already terminated, and its login slot is stale. A visit that
finds the index free or reused by a live login, or the exchange already
terminated, does nothing, so one exchange is never reported twice.

Exchanges of a stale login are found by the reclaim pass. The engine keeps a
login map that holds the login slot of every ESB index, 16 indices to a row,
so the map has ``EXCHANGES/16`` rows (256 at the default build). An entry is
set when an exchange opens and cleared when its ESB index is freed by the
host's close. A re-login or remove starts a pass for its slot in the cycle
after the command is accepted. The pass reads every row once, in increasing
order, and sends a terminate request to the context pipeline for every valid
entry of the slot, in increasing ESB order. A terminate request terminates the
exchange only when the ESB is valid, is not yet terminated and its login is
stale. Otherwise it does nothing, so an entry of the slot that belongs to an
exchange of the new login, or to an ESB index closed and opened again, is left
as it is. Passes run one at a time, in the order of their commands.

The timing of a pass is listed below. A map update is counted from the first
cycle it is offered to the reclaim unit.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - first row read
     - no earlier than 9 cycles after the pass starts
   * - row reads
     - at most one per cycle
   * - map updates seen by a row read
     - every update of that row offered in or before the cycle of the read
   * - pass with no request and no map update
     - ends within ``EXCHANGES/16 + 16`` cycles of its start (272 at the default build)
   * - each map update offered during the pass, or queued in the map when it starts
     - adds at most 2 cycles
   * - each terminate request
     - adds at most 1 cycle, plus the cycles the context pipeline holds it
   * - after reset
     - the map is cleared in ``EXCHANGES/16`` cycles, and a pass started meanwhile waits

An exchange whose opening end pass checked its login before the command was
accepted opens with the old generation. The sequence tracker offers its map
update no later than 8 cycles after the pass starts, so the pass always finds
it. An opening frame whose header pass comes before the acceptance and whose
end pass comes after it opens nothing and is dropped (``NO_LOGIN``, section
8.5). After a re-login, an opening frame whose header pass follows the
acceptance opens its exchange for the new login.

From the cycle after the command is accepted, every frame of an exchange of
the old login is dropped and counted (``NO_LOGIN``), whether the pass has
reached its exchange or not. From the same cycle the open and held sequences
of those exchanges no longer count toward the ``CONCURRENT_SEQ`` limit of the
slot (section 8.1), so after a re-login the limit counts only sequences of the
new login. A first-sequence frame whose tag is that of an
exchange of the old login replaces the tag and terminates the old exchange at
once (section 7.2), and the pass then finds it terminated and leaves it. The
``TERMINATED`` entries of the old login are written as the context pipeline
executes the requests, so some of them can follow ``DONE``.

After a re-login the slot is valid with its new generation from the cycle
after the acceptance, and frames of the new login are handled normally while
the pass runs. An exchange that the new login opens during the pass can receive
a terminate request, because its map entry carries the same slot, but its
login is live and the request does nothing. After a remove, the slot can be
installed again only after ``DONE``, when the pass has ended.

10 Placement
============

10.1 Buffers
------------

The host gives an exchange a buffer with a ``POST_BUFFER`` command. The buffer
has a length ``L``, a page size ``2^S`` bytes (``S`` from 12 to 16), an offset
``F`` into its first page (below the page size) and ``N`` page addresses, which
the engine reads from host memory into the scatter table at entries ``B`` to
``B+N-1``. A data byte at relative offset ``r`` (``0 <= r < L``) is written at

``scatter[B + ((F + r) >> S)] + ((F + r) & (2^S - 1))``

where a scatter entry is a page-aligned 64-bit address. ``F + L`` must not
exceed ``N * 2^S`` and ``B + N`` must not exceed 8,192, or the command fails
(``RANGE``).

Frames of an exchange with no posted buffer are written to the unsolicited
ring with their RX_ID. The destination of a sequence is chosen at the header
pass of its first frame, so a sequence that started in the ring stays there,
also when its first frame is in its window when a ``POST_BUFFER`` completes.

10.2 Writes
-----------

Payload bytes are realigned to their host address. Fill bytes, bytes at or past
the buffer length and bytes past ``RX_SIZE`` are never written, which
``WSTRB`` ensures. Bursts break at 16 beats, at page boundaries and at 4 KB
boundaries. Up to 32 data bursts are in flight. Completion and unsolicited
ring writes use their own IDs and trackers.

A frame whose SEQ_CNT and offset match the expected values is written as it
arrives (cut-through) when its possible range holds no accepted byte (below).
Every other frame, every frame in random offset mode, every frame written to
the unsolicited ring, and the first frame of a sequence whose offset differs
from the exchange's next offset or that arrives while another sequence of the
exchange is open, is held until its last beat and written only when it is
accepted. A cut-through frame that is then rejected can only have written
bytes of its payload inside its write range (below), and never a byte accepted
before the frame. A frame between its header and end pass when a close, abort
or termination of its exchange arrives writes no byte after the
``COMMAND_DONE``, ``ABORTED`` or ``TERMINATED`` entry, and that entry does not
wait for the frame's remaining payload.

The length of a frame is known only at its last beat, so a matching frame is
checked over its possible range, the bytes from its offset up to, but not
including, its offset plus the smaller of ``RX_SIZE`` and ``MAX_PAYLOAD``. The
check uses a record of the bytes that the exchange has accepted into its
buffer, which is a low span from offset 0 and at most one island above it. The
record is empty when the exchange opens. The bytes of a frame that opens or
ends its sequence enter the record at its end pass. The bytes of the other
frames of a sequence enter it when the sequence ends, by its last frame, by
the start of another sequence or by a timeout. A span that starts at or below
the end of the low span extends the low span, which takes in the island once
the two meet. Any other span widens the island to cover it. A matching frame
is held when its possible range meets the record, when its own sequence has an
accepted byte at or past its offset, or while another sequence of the exchange
is open, unless its possible range lies below the island and the other
sequence is marked as lying above it. A sequence is marked when its first
frame starts or widens the island. The mark is cleared when the island meets
the low span, and by a later frame of the sequence that carries payload to be
written to the buffer, passed the offset check, and has an offset below the
start of the island or finds no island. The bytes of an open sequence's later
frames are not in the record, so the mark stands only while all of them lie at
or above the start of the island. A frame that clears the mark writes the ESB
(section 14). In random offset mode every frame is held, and with
continuously increasing SEQ_CNT only one sequence is open, so the mark is not
used there and no frame clears it. Because the record widens spans, a frame whose
bytes would not have met an accepted byte can still be held.

A cut-through frame can be written ahead of an older held frame, and the held
frame is then written in the cycles that the cut-through frames leave on the
write channel. Frames of one sequence never place the same bytes, and a SEQ_ID
is not reused while frames of its earlier sequence can still arrive (section
16). The write range of a frame runs from its offset up to, but not including,
its offset plus the smallest of ``RX_SIZE``, ``MAX_PAYLOAD`` and the bytes
left in the buffer. A cut-through frame of the held frame's exchange and
another SEQ_ID whose write range meets the held frame's is written after the
held frame, so where two sequences of an exchange place the same bytes, the
bytes of the frame that arrived later remain. Where the buffers of two
exchanges share host bytes, the order of their writes is free.

A completion entry is written only after the write responses of all the data
it reports have returned. The exchange's next offset, which decides the
cut-through of a first frame, starts at zero and changes only when a sequence
whose frames carry a relative offset ends, so a command sequence does not move
it.

11 Host Rings
=============

11.1 Command ring
-----------------

The command ring holds 64-byte entries at ``CMD_BASE`` (64-byte aligned),
``2^CMD_SIZE`` entries. Software writes entries and then ``CMD_PRODUCER``. The
engine reads entries in order while ``CMD_CONSUMER`` differs from
``CMD_PRODUCER`` and ``CONTROL.CMD_ENABLE`` is set, and advances
``CMD_CONSUMER`` as it takes each one. Indices run from 0 to ``2^CMD_SIZE - 1``.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - opcode
   * - 3:2
     - RX_ID
   * - 7:4
     - tag, returned in the command's completion
   * - 11:8
     - buffer length ``L``
   * - 12 (bits 4:0)
     - page shift ``S``
   * - 15:14
     - first page offset ``F``
   * - 17:16 (bits 12:0)
     - scatter base ``B``
   * - 19:18
     - page count ``N``
   * - 27:20
     - host address of the page list (``N`` 8-byte entries)

The opcodes are listed below. Every command produces exactly one
``COMMAND_DONE`` or ``COMMAND_ERROR`` entry carrying its tag and opcode,
except that a ``SEND_SEQUENCE`` or ``SEND_FRAME`` produces exactly one
``TX_DONE`` or one ``COMMAND_ERROR``.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Action
   * - 01h
     - ``POST_BUFFER``
     - load the page list and attach the buffer to the exchange; error ``BUSY`` when a buffer is already attached
   * - 02h
     - ``SEND_SEQUENCE``
     - send L bytes of host memory as one sequence of the exchange (section 4.3)
   * - 03h
     - ``SEND_FRAME``
     - send one frame with the header given, outside any exchange state
   * - 04h
     - ``ABORT_EXCHANGE``
     - abort the exchange (section 9.4)
   * - 05h
     - ``CLOSE_EXCHANGE``
     - end the exchange if it is still open, report the loss of each open sequence and apply the policy (section 9.2), delete its tag and free its ESB index

A command naming an RX_ID at or above the exchange count, or an ESB that is not
valid, fails with ``RX_ID``. A ``POST_BUFFER`` for a terminated exchange fails
with ``TERMINATED``. ``POST_BUFFER`` also fails with ``RANGE`` when ``S`` is
outside 12 to 16, ``F`` is not below the page size or ``N`` is zero. When a
command has several faults, the first in this order is reported: entry read
error (``READ``, with whatever tag the read returned), opcode, RX_ID out of
range, range, page list read error (``READ``), ESB not valid (``RX_ID``),
``TERMINATED``, ``BUSY``. Entries that the host queues reject themselves are
written after every earlier command's entry.

The engine reads ahead of execution. Up to 64 entries are in flight or
buffered, besides the entry being executed and the next one, which waits for
it. Transmit commands that the transmit sequencer holds, from their hand-over
to their end or refusal (up to 80: 32 queued and 48 in sequence contexts),
count against the 64, down to a floor of 16 entries, so the entries behind a burst of transmit
commands are read as the commands leave the sequencer and not among the
first payload reads. Entries are read in bursts of one to eight whole entries, and several
bursts can be outstanding. A burst holds only entries that ``CMD_PRODUCER``
has posted, ends at the last entry of the ring at the latest and never
crosses a 512-byte boundary of host memory. ``CMD_CONSUMER`` advances when an
entry has been read, so it can be up to 66 entries ahead of the command being
executed, and entries are executed in ring order. A read
error on either beat of an entry fails that entry alone, even when the other
entries of its burst read without error.

The intake takes one entry every 4 cycles or better, with every command
taken as soon as it is offered and a command-ring read latency of up to 128
cycles.

A ``SEND_SEQUENCE`` entry holds the fields below. Bytes that are not listed
are ignored.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - opcode 02h
   * - 3:2
     - RX_ID
   * - 7:4
     - tag
   * - 11:8
     - length L in bytes, 1 to 16,777,215
   * - 27:20
     - host byte address of the payload, any alignment, contiguous
   * - 28
     - R_CTL
   * - 29
     - TYPE
   * - 30
     - DF_CTL
   * - 31
     - flags: bit 0 ``FIRST_SEQ``, bit 1 ``LAST_SEQ``, bit 2 ``SEQ_INIT`` (pass the sequence initiative with the last frame), bit 3 ``RO`` (Parameter carries the relative offset)
   * - 35:32
     - Parameter base

A ``SEND_FRAME`` entry holds the fields below. The header words are in the
order of the frame header, each in the byte order of the entry.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - opcode 03h
   * - 7:4
     - tag
   * - 11:8
     - length L in bytes, 0 to ``MAX_PAYLOAD``
   * - 27:20
     - host byte address of the payload, any alignment
   * - 43:40
     - word 0: R_CTL (bits 31:24), D_ID (23:0)
   * - 47:44
     - word 1: CS_CTL (31:24), S_ID (23:0)
   * - 51:48
     - word 2: TYPE (31:24), F_CTL (23:0)
   * - 55:52
     - word 3: SEQ_ID (31:24), DF_CTL (23:16), SEQ_CNT (15:0)
   * - 59:56
     - word 4: OX_ID (31:16), RX_ID (15:0)
   * - 63:60
     - word 5: Parameter

A transmit command is checked in two steps. When it is read, after the entry
read and the opcode, a ``SEND_SEQUENCE`` fails with ``RX_ID`` when its RX_ID
is at or above the exchange count and with ``RANGE`` when L is 0 or above
16,777,215. A ``SEND_FRAME`` fails with ``RANGE`` when L is above
``MAX_PAYLOAD``. These errors are written in ring order. A command that passes
goes to the transmit sequencer, which holds up to 32 commands. When it is
full, the execution of commands stalls until a command leaves it, and reading
goes on until the entries of section 11.1 are buffered.

The sequencer has 16 slots, and a slot holds one active sequence or frame. A
sequence gives its slot back once the payload reads of all its frames are
queued, which can be well before its last frame is sent, and it stays active
until its end. Up to 48 sequences and frames read ahead are held at once, and
a waiting command needs one of these 48 places, as well as a slot, to start.
Each exchange has at most one active sequence. A later ``SEND_SEQUENCE`` of an
exchange waits, in ring order, until the active one has ended, and it never
holds up the commands of other exchanges. A waiting ``SEND_SEQUENCE`` whose
data fits one frame can take a slot for a few cycles to read its payload ahead
of its start, while the sequence before it still sends. Its frame is sent only
after its start, and it is dropped when the start fails. While such a frame
waits for its start, one slot is kept for the starts of commands that read
ahead. A ``SEND_FRAME`` waits only for a
free slot. A waiting ``SEND_SEQUENCE`` is started when it is the oldest
waiting command of its exchange, no sequence of the exchange is active and a
slot is free. Free slots go to the waiting commands that can start in ring
order, so a ``SEND_FRAME`` never takes a slot ahead of an older
``SEND_SEQUENCE`` that can start. The start checks the exchange in the order below, and a command
that fails is reported in a ``COMMAND_ERROR`` entry and sends nothing.

.. list-table::
   :header-rows: 1

   * - Check at the start
     - Reason
   * - ESB not valid
     - ``RX_ID``
   * - exchange terminated
     - ``TERMINATED``
   * - exchange ended, discarding or aborting, or in continuously increasing SEQ_CNT mode with a received sequence open (a parked one included)
     - ``STATE``
   * - the port does not hold the sequence initiative
     - ``INITIATIVE``

The port takes the sequence initiative when it accepts a frame with the
end-of-sequence and sequence-initiative flags. It gives the initiative away
when a ``SEND_SEQUENCE`` with ``SEQ_INIT`` has sent all of its frames. A new
exchange opens without it. The FCP command frame that opens an exchange
usually transfers the initiative, which gives it to the port.

The ``TX_DONE`` and ``COMMAND_ERROR`` entries of transmit commands that reach
the sequencer are written when the command ends or its start fails, so they
do not keep ring order with the entries of other commands.

11.2 Completion ring
--------------------

The completion ring holds 32-byte entries at ``CPL_BASE`` (32-byte aligned),
``2^CPL_SIZE`` entries. The engine writes an entry at ``CPL_PRODUCER`` and
advances it. The ring is full when the next producer index equals
``CPL_CONSUMER``, and a full ring stalls the engine until software advances
``CPL_CONSUMER``. The phase bit of an entry is 1 on the first pass through
the ring after reset and flips on every wrap.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - type
   * - 8
     - phase
   * - 15:9
     - flags (bit 9 ``LOSS``, 10 ``LAST_SEQ``, 11 ``SEQ_INIT``, 12 ``WRITE_ERROR``, 13 ``RING``, 14 ``EXCH_ENDED``, 15 ``SEQ_ID_VALID``)
   * - 23:16
     - reason
   * - 47:32
     - RX_ID
   * - 63:48
     - OX_ID
   * - 87:64
     - S_ID
   * - 95:88
     - SEQ_ID
   * - 111:96
     - first SEQ_CNT
   * - 127:112
     - last SEQ_CNT
   * - 159:128
     - byte count
   * - 175:160
     - unsolicited slot of the last frame (``RING`` set)
   * - 191:176
     - login slot
   * - 223:192
     - command tag (command entries)
   * - 231:224
     - command opcode (command entries)

The entries that one operation causes are written in this order: the
``NEW_EXCHANGE`` of an exchange it opens, a loss charged to an older sequence
and that sequence's result, a ``FIRST_MISSING`` loss, ``LIMIT`` or
``REFUSED``, the operation's own
``LOSS``, its sequence's result, a held sequence released by it, another
sequence discarded with it, ``ABORTED`` or ``TERMINATED``, and last
``COMMAND_DONE`` or ``COMMAND_ERROR``. Sequences that one operation ends are
reported older first and a held one last, which orders the ``SEQ_DISCARDED``
entries of a discard and the ``LOSS`` entries of a close. An abort or
termination that finds a transmit sequence of its exchange active writes its
``ABORTED`` or ``TERMINATED`` entry right after that sequence's ``TX_DONE``,
so the ``COMMAND_DONE`` of such an ``ABORT_EXCHANGE`` is written first. A
termination that comes after such an abort and before that ``TX_DONE`` replaces the
abort's entry (section 9.4), so ``TERMINATED`` alone follows the ``TX_DONE``.

A ``REFUSED`` entry carries the frame header in bits 255:64 instead of the
fields above, in the layout of the unsolicited descriptor (word 0, R_CTL and
D_ID, in bits 255:224, Parameter in bits 95:64).

.. list-table::
   :header-rows: 1

   * - Type
     - Entry
     - Written when
   * - 01h
     - ``NEW_EXCHANGE``
     - an exchange opens, before any other entry of it
   * - 02h
     - ``SEQ_DELIVERED``
     - a sequence is delivered
   * - 03h
     - ``SEQ_DISCARDED``
     - a sequence is discarded
   * - 04h
     - ``LOSS``
     - a loss is found; reason 1 gap, 2 offset, 3 rejected, 4 timeout, 5 ring full, 6 first frames missing
   * - 05h
     - ``REFUSED``
     - an exchange is refused; reason 1 table full, 2 no ESB, 3 policy, 4 no sequence
   * - 06h
     - ``LIMIT``
     - a frame exceeded an open-sequence limit
   * - 07h
     - ``ABORTED``
     - an abort has quiesced (section 9.4)
   * - 08h
     - ``TERMINATED``
     - a terminated exchange has quiesced (section 9.5)
   * - 09h
     - ``TX_DONE``
     - a ``SEND_SEQUENCE`` or ``SEND_FRAME`` ended; reason 0 sent, 1 read error, 2 stopped
   * - 0Ah
     - ``COMMAND_DONE``
     - a command finished
   * - 0Bh
     - ``COMMAND_ERROR``
     - a command failed; reason 1 opcode, 2 RX_ID, 3 busy, 4 range, 5 read error, 6 terminated, 7 initiative, 8 state

Besides its type, phase and reason, each entry fills the fields listed below.
The exchange fields are RX_ID, OX_ID, S_ID and login slot of the entry's
exchange. A field that is not listed is zero, and a field given as undefined
can hold any value.

.. list-table::
   :header-rows: 1

   * - Entry
     - Fields
   * - ``NEW_EXCHANGE``
     - exchange fields, SEQ_ID of the opening frame
   * - ``SEQ_DELIVERED``
     - exchange fields, SEQ_ID, first and last SEQ_CNT, byte count (data bytes), unsolicited slot (undefined with ``RING`` clear), flags ``LOSS``, ``LAST_SEQ``, ``SEQ_INIT``, ``WRITE_ERROR``, ``RING`` and ``EXCH_ENDED``
   * - ``SEQ_DISCARDED``
     - exchange fields, SEQ_ID, flag ``WRITE_ERROR``
   * - ``LOSS``
     - exchange fields, SEQ_ID, first and last SEQ_CNT of the lost frames
   * - ``REFUSED``
     - the frame header in bits 255:64, as given above
   * - ``LIMIT``
     - exchange fields, SEQ_ID of the refused frame, its SEQ_CNT as first and last SEQ_CNT
   * - ``ABORTED``, ``TERMINATED``
     - exchange fields, SEQ_ID and first and last SEQ_CNT as in section 9.4, flags ``SEQ_ID_VALID`` and ``WRITE_ERROR``
   * - ``TX_DONE``
     - as in the table below
   * - ``COMMAND_DONE``, ``COMMAND_ERROR``
     - RX_ID, tag and opcode of the command entry as read; OX_ID, S_ID and login slot of the exchange when the command reached the context pipeline with a valid ESB, undefined otherwise

``LAST_SEQ`` and ``EXCH_ENDED`` of a ``SEQ_DELIVERED`` entry are the
last-sequence flag of its end frame, and ``SEQ_INIT`` is the
sequence-initiative flag of that frame. All three are clear for a sequence
delivered without an end frame. For a sequence opened by a frame without the
start flag, the first SEQ_CNT is the first one that the sequence counts as
missing, also when a refused sequence opens later. That is 0 in normal mode,
and in continuously increasing mode the exchange's next SEQ_CNT, or the first
SEQ_CNT that section 8.3 gives when the frame ends an open sequence.

A ``TX_DONE`` entry holds the fields below. Fields that are not listed are
zero.

.. list-table::
   :header-rows: 1

   * - Field
     - ``SEND_SEQUENCE``
     - ``SEND_FRAME``
   * - reason
     - 0 all frames sent, 1 a payload read failed, 2 stopped by an abort, close or termination before its last frame
     - 0 sent, 1 the payload read failed
   * - flags
     - ``LAST_SEQ`` and ``SEQ_INIT`` as the command asked, only with reason 0; ``EXCH_ENDED`` when the sequence ended the exchange; ``SEQ_ID_VALID``
     - ``SEQ_ID_VALID``
   * - RX_ID, OX_ID
     - of the exchange
     - from the header
   * - S_ID
     - the peer's N_Port ID
     - D_ID of the header
   * - SEQ_ID
     - SEQ_ID of the sequence
     - from the header
   * - first SEQ_CNT
     - SEQ_CNT of the first frame
     - from the header
   * - last SEQ_CNT
     - SEQ_CNT of the last frame sent; the first less one when no frame was sent
     - from the header
   * - byte count
     - data bytes sent, without fill
     - L when sent, 0 otherwise
   * - login slot
     - login of the exchange
     - 0
   * - command tag, opcode
     - from the command
     - from the command

A sequence ends with reason 0 exactly when all of its frames were sent. With
reason 1 the frames before the one whose payload read failed were sent, and
that frame and every later one were not. With reason 2 every frame that had
begun when the stop reached the sequencer was sent whole, and no later one
was. When a ``SEND_SEQUENCE`` with ``LAST_SEQ`` ends with reason 0 on an open
exchange, the exchange ends as at the completion of a received last sequence
(section 8.6), and ``TX_DONE`` has ``EXCH_ENDED`` set. A ``SEND_SEQUENCE``
with ``SEQ_INIT`` that ends with reason 0 gives the initiative away. In
continuously increasing SEQ_CNT mode the exchange's next SEQ_CNT becomes the
last SEQ_CNT of ``TX_DONE`` plus one, whatever the reason.

11.3 Unsolicited ring
---------------------

The unsolicited ring is ``2^UNS_SIZE`` slots of 4 KB at ``UNS_BASE`` (4 KB
aligned). The engine fills the slot at ``UNS_PRODUCER`` and advances it. A slot
holds a 64-byte descriptor followed by the frame payload at byte 64, written
as received, fill bytes included. The descriptor is written after the payload
and its responses, so a descriptor with the current phase marks a complete
slot.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 191:0
     - frame header, word 0 in bits 191:160
   * - 207:192
     - payload length in bytes
   * - 223:208
     - RX_ID assigned by the engine (FFFFh for firmware frames and for an ABTS that names no exchange)
   * - 235:224
     - decoded F_CTL flags and the start flag (bit 235)
   * - 239:236
     - status: 0 good, 1 write error
   * - 241:240
     - class: 0 context, 1 ABTS, 2 firmware
   * - 255
     - phase, 1 on the first pass after reset

The ring is full when the next producer index equals ``UNS_CONSUMER``. A
firmware frame that finds the ring full is dropped and counted
(``RING_FULL``). A context frame that finds it full is rejected, so its
SEQ_CNT counts as lost (reason ``RING_FULL``). A frame that would open an
exchange still opens it, with that loss recorded (section 7.2). The slot is
reserved when the frame is accepted. The order of a write of ``UNS_CONSUMER``
and the ring-full decision of a frame whose end pass falls in the same few
cycles is free, so the frame takes the freed slot or is counted
``RING_FULL``.

12 Registers
============

The registers are listed below. Reset values are zero unless given.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 000h
     - ``ID``
     - RO
     - 4346_5832h
   * - 004h
     - ``BUILD``
     - RO
     - [3:0] ``EXCH_LOG2``, [7:4] ``LOGIN_LOG2``, [11:8] log2 of the sequence count, [27:16] ``MAX_PAYLOAD``
   * - 008h
     - ``CONTROL``
     - RW
     - bit 0 ``RX_ENABLE`` (frames are accepted), bit 1 ``CMD_ENABLE`` (command ring fetched)
   * - 00Ch
     - ``STATUS``
     - RO
     - bit 0 ``INIT_DONE``, bit 1 ``IDLE`` (no unit has work in progress, the condition of the idle target of section 15), bit 2 ``LOGIN_BUSY``
   * - 010h
     - ``PORT_ID``
     - RW
     - [23:0] port ID compared with D_ID
   * - 014h
     - ``FCP_TYPE``
     - RW
     - [7:0] TYPE of context frames, reset 08h
   * - 018h
     - ``TICK_PERIOD``
     - RW
     - [23:0] cycles per timer tick, reset 320
   * - 020h
     - ``IRQ_STATUS``
     - RW1C
     - bit 0 completion written, 1 unsolicited slot filled, 2 login command done, 3 AXI error
   * - 024h
     - ``IRQ_MASK``
     - RW
     - 1 enables the status bit onto ``irq``
   * - 030h, 034h
     - ``CMD_BASE_LO/HI``
     - RW
     - command ring base address
   * - 038h
     - ``CMD_SIZE``
     - RW
     - [3:0] log2 of the entry count, 1 to 12
   * - 03Ch
     - ``CMD_PRODUCER``
     - RW
     - written by software
   * - 040h
     - ``CMD_CONSUMER``
     - RO
     - next entry the engine reads
   * - 050h, 054h
     - ``CPL_BASE_LO/HI``
     - RW
     - completion ring base address
   * - 058h
     - ``CPL_SIZE``
     - RW
     - [3:0] log2 of the entry count, 1 to 15
   * - 05Ch
     - ``CPL_PRODUCER``
     - RO
     - next entry the engine writes
   * - 060h
     - ``CPL_CONSUMER``
     - RW
     - written by software
   * - 070h, 074h
     - ``UNS_BASE_LO/HI``
     - RW
     - unsolicited ring base address
   * - 078h
     - ``UNS_SIZE``
     - RW
     - [3:0] log2 of the slot count, 1 to 12
   * - 07Ch
     - ``UNS_PRODUCER``
     - RO
     - next slot the engine fills
   * - 080h
     - ``UNS_CONSUMER``
     - RW
     - written by software
   * - 090h
     - ``LOGIN_CMD``
     - WO
     - [1:0] op, [24:16] slot, bit 31 ``GO``
   * - 094h
     - ``LOGIN_S_ID``
     - RW
     - [23:0] S_ID for install
   * - 098h, 09Ch
     - ``LOGIN_PARAM_LO/HI``
     - RW
     - parameter record, bits 31:0 and 63:32
   * - 0A0h
     - ``LOGIN_STATUS``
     - RO
     - bit 0 ``BUSY``, bit 1 ``DONE``, [6:4] error (0 none, 1 slot, 2 duplicate, 3 full, 4 not valid)
   * - 0B0h
     - ``TIMER_NOW``
     - RO
     - [15:0] tick count, section 9.3
   * - 0B4h
     - ``TIMER_CHECKS``
     - RW
     - sequence checks sent by the timer wheel; saturating; a write clears
   * - 0C0h
     - ``TX_FRAMES``
     - RO
     - frames accepted by the MAC transmit port; wraps at 32 bits
   * - 0C4h
     - ``TX_STATUS``
     - RO
     - [4:0] sequencer slots in use, [13:8] transmit commands held that have not started, [21:16] ``SEND_SEQUENCE`` commands started and not completed
   * - 100h to 13Ch
     - ``DROP_COUNT[0..15]``
     - RW
     - frames dropped by reason, table 12.1; saturating; a write clears
   * - 140h
     - ``RX_FRAMES``
     - RW
     - frames accepted; saturating; a write clears

Ring base, size and consumer registers must be written while the ring is idle.
The alignment bits of the ring bases (``CMD_BASE_LO[5:0]``,
``CPL_BASE_LO[4:0]``, ``UNS_BASE_LO[11:0]``) read as zero, and so do reserved
bits and the index bits above a ring's size. A size outside its range reads
back as written and acts as the nearest limit. While ``RX_ENABLE`` is clear
``s_rx_ready`` is low, also inside a frame, and that frame completes once the
bit is set again. An access with ``paddr[1:0]`` other than zero completes with
``pslverr``. A write to a read-only register is ignored without an error, and
``LOGIN_CMD`` reads as zero. An event that increments a counter in the cycles
of a write that clears it is counted after the clear, and an interrupt event
in the cycle of a write-1-to-clear keeps its bit set. ``RX_FRAMES`` counts every
frame that no drop counter counts, firmware frames included.

``TX_STATUS`` bits 21:16 count a ``SEND_SEQUENCE`` from the acceptance of its
start (section 11.1) until its ``TX_DONE`` is issued, so a sequence whose last
frame is still leaving for the MAC is counted although it holds no slot. A
command whose start fails, and a ``SEND_FRAME``, is never counted. The
``TX_DONE`` entry is written to the ring after the earlier writes of its
exchange, so it can reach the ring a few cycles after the count has dropped.
Drop reasons index the counters as listed below.

.. list-table::
   :header-rows: 1

   * - Index
     - Reason
   * - 1
     - ``D_ID`` mismatch
   * - 2
     - ``OX_ID`` FFFFh
   * - 3
     - ``NO_LOGIN``: S_ID not installed or login stale
   * - 4
     - ``RX_ID`` not valid for the frame
   * - 5
     - ``NO_EXCHANGE``: key miss without the first sequence flag
   * - 6
     - ``REFUSED`` exchange
   * - 7
     - ``CRC`` bad
   * - 8
     - ``OVERSIZE`` or past the buffer
   * - 9
     - ``DUPLICATE``
   * - 10
     - ``STALE`` frame of an ended sequence
   * - 11
     - ``LIMIT`` on open sequences
   * - 12
     - ``DISCARD``: sequence or exchange discarding, or exchange ended
   * - 13
     - ``ABORTING``
   * - 14
     - ``RING_FULL``
   * - 15
     - ``OFFSET`` mismatch

12.2 Drop precedence
--------------------

A frame with several faults is counted once, for the first of these in
order: a bad CRC (whatever else is wrong with its header), ``D_ID``,
``OX_ID``, ``NO_LOGIN``, the exchange lookup (``RX_ID``, ``NO_EXCHANGE``,
``REFUSED``), the state of the exchange (``ABORTING``, ``DISCARD``), ``STALE``,
``DUPLICATE``, ``LIMIT``, a discarding sequence (``DISCARD``), ``OVERSIZE``,
``OFFSET``, ``RING_FULL``. Refusal reasons follow the same idea: table full, no
ESB, policy, no sequence.

Under Discard Sequence and Discard Exchange the frame that reveals a gap
belongs to a sequence that is now discarding, so it is dropped (``DISCARD``)
and never written. Under Process it is accepted. In continuously increasing
offset mode a frame after a gap sets the expected offset to its own Parameter
plus its data length, and a rejected frame moves the expected SEQ_CNT and
offset past itself, so one loss does not reject every later frame. Each
rejected frame gets its own ``LOSS`` entry.

Under Process every loss gets its own ``LOSS`` entry, a later timeout or close
included. A discarding sequence, and an exchange under Discard Exchange,
report nothing further, except the ``LOSS`` entry that a timeout of a
discarding sequence writes under Discard Sequence (section 9.3). That entry
covers the SEQ_CNTs from the sequence's next expected one up to the next
flagged frame, which are not reported again. An unflagged frame that opens a sequence after a gap in
continuously increasing mode reports ``FIRST_MISSING`` before the limit check.
With no other sequence of the exchange open, or under Discard Exchange, the
range runs from the exchange's next SEQ_CNT to its own less one. With an open
sequence the range is the frame's share of the split of section 8.3. A
``LIMIT`` entry carries the refused SEQ_ID. In normal mode under Process or
Discard Sequence an unflagged frame refused at the limit is reported by its
``LIMIT`` entry alone. Under Discard Exchange such a frame reports its
``FIRST_MISSING`` loss and discards the exchange with no ``LIMIT`` (section
9.2), and it is counted ``DISCARD``. A refused sequence under Discard
Exchange gets no ``SEQ_DISCARDED`` of its own, while the open and held
sequences each get one. A rejected end-of-sequence frame still ends its
sequence (delivered with ``LOSS`` under Process, with that frame's SEQ_CNT as
the last, or ``SEQ_DISCARDED`` under Discard Sequence), and its last-sequence
flag still ends the exchange. The end frame of a sequence that is already
discarding is dropped (``DISCARD``) and ends the sequence, and its
last-sequence flag ends the exchange. Frames of a held sequence are
``STALE``. The highest SEQ_CNT in ``ABORTED`` counts refused and discarded frames.

A second ABTS for an aborting exchange is written to the unsolicited ring and
writes no second ``ABORTED``. An ABTS
that finds the unsolicited ring full is dropped (``RING_FULL``) and aborts
nothing. After a timeout (section 9.3) or a discard, the gap before the next
flagged frame is not reported again.

13 Requests That Meet
=====================

The outcomes below hold wherever two requests meet on one exchange, sequence
or table row. The context pipeline handles operations one at a time in the
order they reach it, so the order of two requests is the order of their
arrival at the pipeline, and each outcome below follows from that order. A
frame arrives with its header pass. A command arrives when the host queues
offer it to the pipeline, after the checks of section 11.1, and a key lookup
of a frame that arrives later waits for a close or abort that arrived before
it, so the frame sees the tag deleted.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - frame and ``POST_BUFFER`` on one exchange
     - frames whose sequence opened before the post go to the ring; sequences opened after it go to the buffer
   * - frame and ``CLOSE_EXCHANGE`` on one exchange
     - a frame whose header pass comes after the close is dropped (``RX_ID`` or ``NO_EXCHANGE``); a frame in its window when the close arrives is dropped at its end pass and counted ``RX_ID``, also when it named its exchange by key
   * - timer check and the last frame of a sequence
     - a frame between its header and end pass counts as activity, so the sequence completes and is not timed out
   * - timer check and another frame of the exchange
     - a frame counts as activity of the sequences whose state its header pass read (section 9.3): its own sequence and, in continuously increasing mode, the open sequence that it would end by starting the next; a frame of another sequence does not delay a timeout
   * - timer check and an abort, close or termination of its exchange
     - whichever reaches the pipeline first ends the sequence; a check that comes later does nothing
   * - two timer checks of one sequence
     - only the check from the wheel slot of the sequence's latest arm acts; the other does nothing
   * - reclaim visit and a frame or command on its exchange
     - applied in pipeline order; a frame in its window when the exchange is terminated is dropped at its end pass, counted ``NO_LOGIN`` when its login is stale (section 8.5) and ``ABORTING`` otherwise
   * - ABTS or ``ABORT_EXCHANGE`` and frames in flight
     - a frame whose end pass precedes the abort is placed; a frame in its window when the abort arrives is dropped at its end pass (``ABORTING``), and so is every later one; ``ABORTED`` follows every accepted byte
   * - two opens in one tag set
     - the second waits for the first's end pass, then takes the next free way
   * - close and an open in one tag set
     - applied in pipeline order; no way is lost or held twice
   * - a delete and an open of a key of another set that needs the deleted CAM entry
     - the order is free while the delete is not yet written to the tag table (section 7.2); no entry is lost or held twice
   * - login command and frames
     - frames whose login check follows the command's acceptance see the new state
   * - re-login or remove and an exchange opening in the same slot
     - an exchange whose end pass checked the login before the acceptance is opened with the old generation and terminated by the pass; a frame whose header pass comes before the acceptance and whose end pass after it is dropped (``NO_LOGIN``); after a re-login a frame whose header pass follows the acceptance opens the exchange for the new login
   * - terminate request and ``CLOSE_EXCHANGE`` on one exchange
     - applied in pipeline order; a close first frees the ESB index and the request does nothing, a request first terminates the exchange and the close then frees it
   * - terminate request and a first-sequence frame that replaces the tag of the same exchange
     - the exchange is terminated once, by the first of the two, and reported once
   * - terminate request and an ESB index closed and opened again
     - the request acts on the exchange that holds the index when it is executed, and leaves it unless that exchange's login is stale too
   * - ABTS or ``ABORT_EXCHANGE`` and an active transmit sequence of the exchange
     - the exchange is aborting as in section 9.4 and the sequence stops at a frame boundary, after at most the two frames already queued for the MAC; its ``TX_DONE`` (reason 2, or 0 when every frame was sent) is followed by ``ABORTED``
   * - termination and an active transmit sequence of the exchange
     - as for an abort, with ``TERMINATED`` after the ``TX_DONE``
   * - ABTS or ``ABORT_EXCHANGE``, then a termination, both before the ``TX_DONE`` of an active transmit sequence of the exchange
     - the sequence stops once, for the abort; one ``TERMINATED`` follows its ``TX_DONE`` and no ``ABORTED`` is written
   * - ``CLOSE_EXCHANGE`` and an active transmit sequence of the exchange
     - the close fails with ``BUSY`` and changes nothing else, and the sequence stops as for an abort; the host repeats the close after the ``TX_DONE``
   * - abort, close or termination and a ``SEND_SEQUENCE`` of the exchange that has not started
     - the start that comes after it in the pipeline fails (``STATE``, ``RX_ID`` after a close, ``TERMINATED``)
   * - two ``SEND_SEQUENCE`` commands of one exchange
     - the second waits until the first has ended, and its start sees the state the first left: after ``SEQ_INIT`` it fails (``INITIATIVE``), after ``LAST_SEQ`` it fails (``STATE``)
   * - end of a ``SEND_SEQUENCE`` with ``LAST_SEQ`` and a received frame of the exchange
     - applied in pipeline order; a frame that arrives before the end is handled in the old exchange, even when its end pass comes after the end, and a first-sequence frame of the same key that arrives after it opens a new exchange
   * - ``SEND_SEQUENCE`` and the received frame that passes the initiative to the port
     - applied in pipeline order; a start before the frame's end pass fails (``INITIATIVE``)
   * - a received frame while the port holds the initiative or sends a sequence of the exchange
     - handled by sections 8 and 9 as any other frame; the initiative stays with the port and the transmit sequence goes on
   * - received frames and transmit ends in continuously increasing SEQ_CNT mode
     - one next SEQ_CNT per exchange, which a received frame moves (section 8.2) and the end of a transmit sequence sets (section 11.2), in pipeline order
   * - ``SEND_SEQUENCE`` and an open received sequence in continuously increasing SEQ_CNT mode
     - the start fails (``STATE``), because the exchange's next SEQ_CNT is known only when the received sequence ends; a peer that holds no initiative sends no sequence, so this meets only a protocol error of the peer
   * - 17 or more exchanges with transmit sequences
     - 16 are active; each further one waits for a free slot, in ring order
   * - login command during a reclaim pass
     - ignored while ``BUSY`` is set; the next command runs after ``DONE``
   * - two commands
     - executed in ring order
   * - completion ring full
     - the engine stalls; no entry is lost

14 Context Accesses
===================

A context access is one read or one write of one row of the login RAM, the
ESB RAM or the SSB RAM. Accesses of the login index, the tag table and their
CAMs, the free lists, the timer wheel, the scatter table and the payload
buffers are not context accesses. They are counted and reported beside the
context figure. A received data frame makes at most three context accesses,
except a middle frame that clears its sequence's mark in the record of
accepted bytes (section 10.2), which also writes the ESB and makes four, one
more than the requirement of at most three allows. The accepted frames of the
classes below make exactly the accesses listed. A frame that starts a
sequence and ends another is the frame of section 8.3 in continuously
increasing mode, and the sequence it opens is parked (section 8.1) until its
next frame.

.. list-table::
   :header-rows: 1

   * - Frame
     - ESB read
     - ESB write
     - SSB read
     - SSB write
     - Login read
     - Total
   * - middle of a sequence
     - 1
     - 0
     - 1
     - 1
     - 0
     - 3
   * - middle of a sequence, clears its mark (section 10.2)
     - 1
     - 1
     - 1
     - 1
     - 0
     - 4
   * - opens a sequence that continues and ends none
     - 1
     - 1
     - 0
     - 1
     - 0
     - 3
   * - closes a sequence
     - 1
     - 1
     - 1
     - 0
     - 0
     - 3
   * - single-frame sequence that ends none
     - 1
     - 1
     - 0
     - 0
     - 0
     - 2
   * - starts a sequence and ends another, continues or not
     - 1
     - 1
     - 1
     - 0
     - 0
     - 3
   * - starts a sequence and ends a parked one, continues or not
     - 1
     - 1
     - 0
     - 0
     - 0
     - 2
   * - next frame of a parked sequence, continues
     - 1
     - 1
     - 0
     - 1
     - 0
     - 3
   * - next frame of a parked sequence, closes it
     - 1
     - 1
     - 0
     - 0
     - 0
     - 2
   * - opens an exchange, single frame
     - 0
     - 1
     - 0
     - 0
     - 1
     - 2
   * - opens an exchange, sequence continues
     - 0
     - 1
     - 0
     - 1
     - 1
     - 3

Timer checks, host commands and terminations make context accesses of their
own, which are not counted for any frame. A timer check reads the SSB in its
first pass, reads the ESB and the SSB in its second, and writes the ESB when
it re-arms or times the sequence out.

15 Performance
==============

The figures below are targets. Measured values are in the README, each with the
make target that measured it.

.. list-table::
   :header-rows: 1

   * - Item
     - Target
   * - receive rate
     - back-to-back frames of 128 bytes or more at one transfer per cycle, across all 4,096 exchanges, while the payload and the ring writes that the frames cause fit the AXI write channel
   * - latency
     - at most 40 cycles from the acceptance of a frame's last payload beat to the acceptance of the last W beat of its payload, with AWREADY and WREADY always high
   * - write-response latency at full rate
     - up to 128 cycles from the last W beat of a burst to its B response
   * - transmit rate
     - back-to-back frames of 128 bytes or more at one transfer per cycle to the MAC, with ``m_tx_ready`` high and AXI read latency up to 128 cycles, at full receive rate at the same time, while 16 exchanges each have a sequence to send
   * - idle
     - 1,000 cycles after the last transfer on any port, every unit clock enable is low except the timer tick
   * - clock
     - 320 MHz on ASAP7 at the slow and fast corners

Frames that are held until their last beat (section 10.2) and carry more than
320 bytes cannot meet the latency target, because their payload is written
only after their verdict. A cut-through frame whose write range meets that of
a held frame of another sequence of its own exchange is written after that
frame (section 10.2), so it can miss the target too. These are known misses.
Every other cut-through frame is written ahead of a held frame (section 10.2).
A held frame keeps its own payload until it is written, and a cut-through
frame's payload is freed once it has been read, but every frame behind a held
frame keeps its place in the receive order until the held frame is written.
The payload buffer holds 16 KB, and the receive order holds 1,024 slots of 64
bytes (about 30 frames of 2,112 bytes) from the oldest frame not yet written.
When three quarters of either are in use, or once 14 cut-through frames have
been written ahead of it, the held frame is written ahead of the cut-through
frames. The receive rate is kept, and the cut-through frames that follow miss
the target until the write channel has caught up. Back-to-back frames of 2 KB
leave about one free write cycle per frame, so a held frame in a long stream
of them reaches this point.

When the payload and ring writes of the received frames need more than the
AXI write channel carries, the receive rate is set by the channel. Unaligned
128-byte frames that each form a whole sequence, for example, need six W beats
(five of payload and one completion entry) per five transfers. The transmit
rate is lower with fewer exchanges, because a later sequence of an exchange
starts only after the active one ends and only a single-frame one reads ahead
(section 11.1).

16 Assumptions on the Initiator and the Fabric
==============================================

The rules above detect every loss that the received frames reveal. Some
losses leave no trace, so the engine relies on the assumptions below, which
were found by the protocol model.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Consequence when it is broken
   * - An initiator does not reuse a SEQ_ID within an exchange while a sequence with it can still be open at the recipient (E_D_TOV), nor while its frames can still arrive out of order (R_A_TOV).
     - frames of the new sequence can be taken for copies or late frames of the old one
   * - In normal SEQ_CNT mode the fabric delivers frames in order and without duplicates.
     - a late or duplicated frame can open a phantom sequence
   * - A sequence of which no frame arrives is detectable only in continuously increasing SEQ_CNT mode.
     - in normal mode, Discard Exchange can deliver a sequence after a sequence lost whole
   * - A copy of a first-sequence frame does not arrive after its exchange was closed (R_A_TOV).
     - it opens a new exchange, which firmware resolves
   * - In continuously increasing SEQ_CNT mode the initiator sends the last frame of a sequence before the first frame of the next, and gives every frame of an exchange its own SEQ_CNT.
     - the next sequence's first frame ends a sequence of which no SEQ_CNT is missing, with an empty ``LOSS`` range
