=====================
Kenmare-SCB Interface
=====================

Kenmare-SCB is the coherence bridge of one socket in a four-socket system. Each socket has four
clusters of eight cores, and every core has a private MESI L2 with 64-byte lines. The bridge keeps the
32 cores of its socket coherent with each other and with the other three sockets. It connects to four
cluster ports, three socket links, two AXI4 memory ports toward the memory of the lines that this
socket homes, and an APB4 register port. The block has one clock (``clk``, 533 MHz) and one
synchronous, active-high reset (``rst``).

Widths, field positions and codes named here in capitals (``KMR_...``) are those of the shared include
file ``kmr_defs.vh``. Where a field below is marked as pending, the include does not carry it yet and
this specification is the reference.

Ports
=====

Per-cluster and per-link signals are flattened vectors. Cluster k occupies ``[k*W +: W]`` and link k
occupies ``[k*W +: W]``, where W is the width of one instance. AXI port p occupies ``[p*W +: W]``.

.. list-table::
   :header-rows: 1
   :widths: 24 6 22 48

   * - signal
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - block clock, also the PHY parallel-interface clock
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high
   * - ``socket_id``
     - in
     - 2
     - number of this socket, static while out of reset
   * - ``s_cl_req_valid``, ``s_cl_req_msg``
     - in
     - 4, 4 x 51
     - cluster REQ channel
   * - ``s_cl_req_credit``
     - out
     - 4
     - REQ credit return, one credit per pulse
   * - ``s_cl_rsp_valid``, ``s_cl_rsp_msg``
     - in
     - 4, 4 x 20
     - cluster RSP up channel
   * - ``s_cl_rsp_credit``
     - out
     - 4
     - RSP up credit return
   * - ``s_cl_dat_valid``, ``s_cl_dat_msg``
     - in
     - 4, 4 x 268
     - cluster DAT up channel, one beat per transfer
   * - ``s_cl_dat_credit``
     - out
     - 4
     - DAT up credit return
   * - ``m_cl_snp_valid``, ``m_cl_snp_msg``
     - out
     - 4, 4 x 64
     - cluster SNP channel
   * - ``m_cl_snp_credit``
     - in
     - 4
     - SNP credit return from the cluster
   * - ``m_cl_rsp_valid``, ``m_cl_rsp_msg``
     - out
     - 4, 4 x 14
     - cluster RSP down channel
   * - ``m_cl_rsp_credit``
     - in
     - 4
     - RSP down credit return
   * - ``m_cl_dat_valid``, ``m_cl_dat_msg``
     - out
     - 4, 4 x 270
     - cluster DAT down channel, one beat per transfer
   * - ``m_cl_dat_credit``
     - in
     - 4
     - DAT down credit return
   * - ``m_phy_tx_valid``, ``m_phy_tx_flit``
     - out
     - 3, 3 x 512
     - flit to the PHY of each link, one per cycle
   * - ``s_phy_rx_valid``, ``s_phy_rx_flit``
     - in
     - 3, 3 x 512
     - flit from the PHY of each link
   * - ``s_phy_ready``
     - in
     - 3
     - PHY trained, low during its own training and retraining
   * - ``m_phy_retrain_req``
     - out
     - 3
     - retrain request, a level held until ``s_phy_retrain_done`` or until the link goes down
   * - ``s_phy_retrain_done``, ``s_phy_retrain_ok``
     - in
     - 3, 3
     - one-cycle pulse ending a retrain, with its result (1 retrained, 0 failed)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - both
     - 2 ports
     - AXI4 write channels, ID 8 bits, address 46 bits, data 256 bits, user 1 bit
   * - ``m_axi_ar*``, ``m_axi_r*``
     - both
     - 2 ports
     - AXI4 read channels, same widths
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``, ``s_apb_pwdata``
     - in
     - 12, 32
     - APB4 address and write data
   * - ``s_apb_pstrb``, ``s_apb_pprot``
     - in
     - 4, 3
     - APB4 strobe and protection
   * - ``s_apb_pready``, ``s_apb_prdata``, ``s_apb_pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

Addresses
=========

Physical addresses are 46 bits. A line address ``l`` is ``PA[45:6]`` (40 bits) and the memory address
of a line is ``{l, 6'b0}``. Every hash below is a function of the line address alone, so every
operation on one line goes to one slice, one snoop filter set in each cluster and one directory set.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - quantity
     - width
     - definition
   * - home socket
     - 2
     - ``l[39:38]`` (``PA[45:44]``)
   * - slice
     - 2
     - XOR of the twenty 2-bit groups ``l[2i+1:2i]``, i = 0 to 19 (``KMR_SLICE_OF``)
   * - snoop filter set within the slice
     - 11
     - ``l[12:2] ^ l[23:13] ^ l[34:24]`` (``KMR_SF_SET_OF``)
   * - snoop filter tag
     - 27
     - ``l[39:13]`` (``KMR_SF_TAG_OF``)
   * - snoop filter bank
     - 3
     - bits [2:0] of the snoop filter set, the row within the bank is bits [10:3]
   * - directory set within the slice
     - 12
     - ``l[13:2] ^ l[25:14] ^ l[37:26]`` (``KMR_DIR_SET_OF``)
   * - directory tag
     - 24
     - ``l[37:14]`` (``KMR_DIR_TAG_OF``)
   * - AXI port
     - 1
     - bit 0 of the slice

The slice, the set and the tag together determine the line, and the same holds for the directory with
the home socket. Lines that meet in one snoop filter set of one cluster must agree in slice and in
snoop filter set, and they differ in tag. A test builds such a set by choosing any tags
``t = l[39:13]`` (with ``t[26:25]`` the wanted home socket), a set ``s`` and a slice ``q``, and then
setting

* ``l[12:2] = s ^ l[23:13] ^ l[34:24]`` (the two right-hand terms are bits of the tag), and
* ``l[1:0] = q ^ l[3:2] ^ l[5:4] ^ ... ^ l[39:38]``.

Lines that meet in one directory set are built in the same way from tags ``l[37:14]``, with
``l[13:2] = d ^ l[25:14] ^ l[37:26]`` for directory set ``d`` and the same rule for ``l[1:0]``.

As an example, ``PA = 0x2345_6789_ABC0`` has line address ``0x8D_159E_26AF``, home socket 2, slice 2,
snoop filter set ``0x04F`` (bank 7, row 9), snoop filter tag ``0x468_ACF1``, directory set ``0xC96``,
directory tag ``0x34_5678`` and AXI port 0. Keeping the set and the slice and stepping the tag gives
the aliasing lines ``0x8D_159E_46A3`` (``PA 0x2345_6791_A8C0``) and ``0x8D_159E_66A4``
(``PA 0x2345_6799_A900``), both homed at socket 2.

Cluster port
============

Channels and credits
--------------------

A cluster port has six channels without ready signals. The sender of each channel keeps a credit
counter, decrements it for every transfer and may assert valid only while the counter is above zero.
The receiver returns one credit per cycle at most, as a one-cycle pulse on the channel's credit
signal. After reset every sender's counter is zero, and each receiver returns its initial credits one
per cycle once its own initialization is over. Data channels count credits in beats, and a line is two
beats.

.. list-table::
   :header-rows: 1
   :widths: 14 20 18 48

   * - channel
     - direction
     - initial credits
     - credit returned
   * - REQ
     - cluster to bridge
     - 64
     - when the request's transaction ends at the port (see Requests)
   * - RSP up
     - cluster to bridge
     - 16
     - when the bridge has taken the message, without waiting on anything else
   * - DAT up
     - cluster to bridge
     - 16 beats
     - when the bridge has taken the beat, without waiting on anything else
   * - SNP
     - bridge to cluster
     - 1 to 32, chosen by the cluster
     - by the cluster, independent of any core's progress
   * - RSP down
     - bridge to cluster
     - 1 to 32
     - by the cluster, independent of its own requests
   * - DAT down
     - bridge to cluster
     - 1 to 32 beats
     - by the cluster, independent of its own requests

The REQ credits are the port's limit of 64 outstanding requests. A transfer made without a credit, and
a credit returned beyond 32 outstanding on a down channel, are protocol errors. The bridge drops such
a transfer, ignores such a credit and logs the PROTOCOL class.

Message formats
---------------

Core states are encoded I = 0, S = 1, E = 2 and M = 3 (``KMR_CORE_*``). Bits not listed are zero.

REQ, cluster to bridge (51 bits):

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - bits
     - field
     - meaning
   * - 39:0
     - LINE
     - line address
   * - 45:40
     - REQID
     - request id, unique among the port's outstanding requests
   * - 48:46
     - CORE
     - requesting core
   * - 50:49
     - OP
     - 0 ReadShared, 1 ReadUnique, 2 WriteBack, 3 Evict

SNP, bridge to cluster (64 bits):

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - bits
     - field
     - meaning
   * - 39:0
     - LINE
     - line address
   * - 48:40
     - SNPID
     - snoop id, ``{slice, 7-bit entry}``, returned in the answer
   * - 54:49
     - REQID
     - request id of the requester in forwarding snoops, otherwise zero
   * - 57:55
     - REQ_CORE
     - requesting core in forwarding snoops, otherwise zero
   * - 60:58
     - CORE
     - the core that must answer
   * - 63:61
     - OP
     - 0 SnpFwdShared, 1 SnpFwdUnique, 2 SnpShared, 3 SnpUnique, 4 SnpInv

RSP up, cluster to bridge (20 bits):

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - bits
     - field
     - meaning
   * - 8:0
     - ID
     - the snoop id in snoop answers, ``{3'b0, REQID}`` in CompAck and WbData
   * - 11:9
     - CORE
     - the answering core, or the requesting core
   * - 13:12
     - STATE
     - in snoop answers, the state the core keeps (I or S)
   * - 14
     - DIRTY
     - in SnpRespData, the data is dirty (the core held M)
   * - 15
     - CANCEL
     - in WbData, the data was taken by a snoop and no beats follow
   * - 18:16
     - OP
     - 0 SnpResp, 1 SnpRespData, 2 SnpRespFwded, 3 CompAck, 4 WbData
   * - 19
     - HIT
     - in snoop answers, the core held the line when the snoop arrived, zero in CompAck and WbData

DAT up, cluster to bridge (268 bits):

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - bits
     - field
     - meaning
   * - 255:0
     - DATA
     - half line, beat 0 holds bytes 0 to 31
   * - 256
     - POISON
     - the beat is poisoned
   * - 257
     - BEAT
     - beat number
   * - 266:258
     - ID
     - snoop id, or ``{3'b0, REQID}`` of a WriteBack
   * - 267
     - WB
     - the beat belongs to WbData

RSP down, bridge to cluster (14 bits):

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - bits
     - field
     - meaning
   * - 5:0
     - REQID
     - request id being answered
   * - 8:6
     - CORE
     - requesting core
   * - 10:9
     - STATE
     - E in a Comp that grants without data, I in other Comps, zero in WbGo
   * - 11
     - ERR
     - the request failed
   * - 13:12
     - OP
     - 0 Comp, 1 WbGo

DAT down, bridge to cluster (270 bits):

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - bits
     - field
     - meaning
   * - 255:0
     - DATA
     - half line
   * - 256
     - POISON
     - the beat is poisoned
   * - 257
     - BEAT
     - beat number
   * - 258
     - ERR
     - error completion, the data is poisoned and no state is granted
   * - 260:259
     - STATE
     - granted state S, E or M, and I with ERR
   * - 266:261
     - REQID
     - request id being answered
   * - 269:267
     - CORE
     - requesting core

The bridge sends beat 0 of a fill before beat 1 and may place beats of other fills between them. The
cluster may send the beats of its DAT up messages in either order and interleaved with other messages,
and RSP up headers and their DAT up beats in either order.

Requests
--------

A core has at most one outstanding request per line. A request is outstanding from the cycle it is
sent until the core has received its completion and sent its last message (CompAck or WbData). While a
request for a line is outstanding the core sends no other request for that line.

.. list-table::
   :header-rows: 1
   :widths: 14 40 22 24

   * - request
     - bridge answers
     - cluster then sends
     - REQ credit returned
   * - ReadShared
     - a fill in S, E or M, or a forward from another core of the cluster in S or M
     - CompAck
     - after the CompAck
   * - ReadUnique
     - a fill or forward in E or M, or Comp with STATE E when the core already holds S
     - CompAck
     - after the CompAck
   * - WriteBack
     - WbGo
     - WbData, with two beats unless cancelled
     - after the WbData and its beats
   * - Evict
     - Comp with STATE I
     - nothing
     - when the Comp is sent
   * - failed read
     - a fill with ERR set, STATE I and both beats poisoned
     - CompAck
     - after the CompAck
   * - failed WriteBack or Evict
     - Comp with ERR set and STATE I
     - nothing, no data
     - when the Comp is sent

ReadShared is sent only from I. ReadUnique is sent from I or S. WriteBack is sent only from M and
Evict only from E or S, so no line is ever dropped without a request. A core that sends WriteBack
keeps the dirty line and answers snoops for it until WbGo arrives. It then sends the WbData header
with the request id, with CANCEL set if a snoop has meanwhile taken the line, and otherwise two DAT
up beats with WB set, and goes to I. A core that sends Evict goes to I in the cycle in which it
sends it. From then on it holds no copy of the line and does not read it, and it answers every snoop
of the line as a core in I does, with SnpResp, STATE I and HIT clear. The Comp only ends the
request. A core acknowledges every fill and every dataless grant with CompAck, including error
fills. A request id may be used again once the request is no longer outstanding.

How the bridge serves a read depends on the holders of the line in the socket, which the snoop filters
record, and on the socket-level state (I, S or O, where O means the home has granted this socket
ownership). In the table, the requester is core r of cluster c.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - request
     - holders in the socket
     - what the ports show
   * - ReadShared
     - a core of cluster c
     - SnpFwdShared to one such holder, which sends r the data in M if it held M (and goes to I),
       otherwise in S (and keeps S)
   * - ReadShared
     - cores of other clusters only
     - SnpShared to one holder, then a fill to r in M if the returned data is dirty, otherwise in S
   * - ReadShared
     - none
     - the request escalates to the home, then a fill in E if the socket is granted O, otherwise in S
   * - ReadUnique
     - socket in O, r holds S
     - SnpInv to every other holder, then, when all have answered, Comp with STATE E
   * - ReadUnique
     - socket in O, a holder h in cluster c
     - SnpInv to every holder other than h, then, when all have answered, SnpFwdUnique to h, which
       sends r the data in M if it held M, otherwise in E
   * - ReadUnique
     - socket in O, holders in other clusters only
     - SnpUnique to one holder and SnpInv to the others at once, then, when all have answered, a fill
       in M if the returned data is dirty, otherwise in E
   * - ReadUnique
     - socket in S or I
     - the request escalates to the home and SnpInv goes to every other holder at once, then, when
       the grant has arrived and all have answered, a fill in E

The choice of holder, when there are several, is free. The bridge sends no snoop for a line to a core
between a fill, grant or forward to that core and its CompAck, so a snoop never overtakes a fill.

Snoops and answers
------------------

A core answers every snoop, and it does so without waiting for any of its own outstanding requests.
The answer depends only on the core's state when the snoop arrives. A forwarding target sends the data
to the requester named by REQ_CORE inside the cluster, with the granted state in the table, and the
requester treats it as its fill.

.. list-table::
   :header-rows: 1
   :widths: 16 10 22 16 12 24

   * - snoop
     - core state
     - answer
     - data
     - new state
     - requester receives
   * - SnpShared
     - M
     - SnpRespData, DIRTY
     - to the bridge
     - I
     - 
   * - SnpShared
     - E, S
     - SnpRespData
     - to the bridge
     - S
     - 
   * - SnpUnique
     - M
     - SnpRespData, DIRTY
     - to the bridge
     - I
     - 
   * - SnpUnique
     - E, S
     - SnpRespData
     - to the bridge
     - I
     - 
   * - SnpInv
     - M
     - SnpRespData, DIRTY
     - to the bridge
     - I
     - 
   * - SnpInv
     - E, S
     - SnpResp
     - none
     - I
     - 
   * - SnpFwdShared
     - M
     - SnpRespFwded
     - to the requester
     - I
     - M
   * - SnpFwdShared
     - E, S
     - SnpRespFwded
     - to the requester
     - S
     - S
   * - SnpFwdUnique
     - M
     - SnpRespFwded
     - to the requester
     - I
     - M
   * - SnpFwdUnique
     - E, S
     - SnpRespFwded
     - to the requester
     - I
     - E
   * - any
     - I
     - SnpResp
     - none
     - I
     - 

STATE carries the new state, and HIT is set when the core state was not I. A core whose WriteBack
waits for WbGo is in M, and a core whose Evict waits for its Comp is in I.

A snoop can reach a core that no longer holds the line when the core has sent Evict of the line in or
before the cycle in which the snoop arrives. The bridge has then received that Evict before the
answer, and the answer is not an error. The operation goes on as if the core had not held the line. A
read that was to receive the line from that core, through a forward or the data of SnpShared or
SnpUnique, is served from the holders left in the socket, or escalates to the home when none is left,
and it receives the latest value in a state that the request table allows. The bridge may
instead fill it, with no message on a link, from the clean line that an earlier read of the line
received when this read was chained behind that one, in the state that the request table gives.
Which of these happens is free. Broadcast snoops (see Array
errors) also reach cores that do not hold the line. The bridge takes an answer without HIT as such a
miss when it holds an Evict of the answering core, of any line, that was on the REQ channel in or
before the cycle of the answer and has not yet ended at the port, which it does at the latest when
its Comp is sent. Any other snoop that a core answers from I is a protocol error, which the bridge
logs. It then completes the operation as if the core had answered with I, and a read that depended on
the data completes with an error fill.

Rules for the cluster
---------------------

The bridge relies on the following. A cluster that breaks one is outside this specification.

* It sends only with a credit and returns every credit it owes, one per cycle.
* Every core answers every snoop as the table gives, without waiting for its own requests, and the
  cluster returns SNP credits whatever the progress of any single core.
* It accepts every RSP down and DAT down transfer.
* Every core receives the RSP down and SNP messages addressed to it in the order in which the port
  sent them.
* A core has at most one outstanding request per line and never evicts a line for which it has a
  request outstanding.
* A core acknowledges every fill and every dataless grant with CompAck.
* WriteBack has two phases. The core holds the line until WbGo and then sends WbData, cancelled and
  without beats if a snoop has taken the line.
* Evict and WriteBack are the only ways a core gives up a line outside a snoop.
* A core that sends Evict holds no copy of the line from that cycle on, does not read it, and answers
  every snoop of it as a core in I.
* A forwarding target sends the data straight to the requester inside the cluster, with the state that
  the snoop table gives.

Guarantees of the bridge
------------------------

* A core is granted E or M only while the socket holds the line in O and no other core of the socket
  holds it, and only after every invalidation of another holder has been answered.
* A dataless Comp with STATE E is sent only to a core that holds the line in S.
* At most one snoop per line is outstanding to one core, and at most one completion per line is
  outstanding to one core.
* Snoops with one snoop id may go to several cores of a port, but never two at once to one core, and
  at most one of the answers to one snoop id carries data.
* Dirty data always has exactly one holder in the system.
* Every WriteBack receives WbGo and every Evict receives Comp, except from a contained core, which
  receives Comp with ERR.
* A Comp or WbGo and a later snoop to the same core leave the port in that order. RSP down never
  waits for SNP, and the wait of a snoop is bounded by the cluster's RSP down credits.
* A failed read completes with a fill with ERR set, STATE I and both beats poisoned.
* The bridge takes every RSP up and DAT up transfer and returns its credit.

Socket link
===========

The three link instances of a socket are wired so that link k of socket s reaches socket
``(s + k + 1) mod 4``. Link 0 of socket s meets link 2 of socket s+1, and link 1 of socket s meets
link 1 of socket s+2. Bit k of a directory sharer vector names the socket reached through link k. This
section gives what a link partner sees.

Flit format
-----------

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - bits
     - field
     - meaning
   * - 511:480
     - CRC
     - CRC-32 of bits 479:0
   * - 479:472
     - SEQ
     - sequence number of a CTRL or DATA flit, zero in other flits
   * - 471:464
     - ACK
     - sequence number of the last flit received in order, 255 before any
   * - 463:456
     - CREDIT_REQ
     - cumulative REQ credit count
   * - 455:448
     - CREDIT_SNP
     - cumulative SNP credit count
   * - 447:440
     - CREDIT_RSP
     - cumulative RSP credit count
   * - 439:432
     - CREDIT_DAT
     - cumulative DAT credit count, in beats
   * - 431:428
     - TYPE
     - 0 IDLE, 1 CTRL, 2 DATA, 3 NAK, 4 INIT, 5 INIT_ACK
   * - 427:0
     - payload
     - by type, unused bits zero

A CTRL flit carries up to five message slots, slot i at bits ``[72i+71:72i]``. A DATA flit carries two
slots at bits 143:0, a data header at bits 169:144 and one beat at bits 425:170. A slot holds a valid
bit at its bit 71 and a 64-bit link message at bits 63:0, and an empty slot is all zero. The payload
of a NAK holds the expected sequence number at bits 7:0. IDLE, INIT and INIT_ACK flits have an
all-zero payload. CTRL and DATA flits are sequenced, and the other types are not.

The CRC field holds ``zlib.crc32`` of the 60 bytes 0 to 59, where byte i is flit bits ``[8i+7:8i]``,
as an unsigned 32-bit number with its least significant bit at flit bit 480. This is the reflected
CRC-32 with polynomial ``0x04C11DB7``, initial value ``0xFFFFFFFF`` and final XOR ``0xFFFFFFFF``. For
example, 60 zero bytes give ``0x0412_8908``, and an IDLE flit with ACK 255 and the initial credit
fields (32, 32, 64, 64) is ``0x58E2CF81_00FF2020_4040_0...0`` in hexadecimal from bit 511 down.

Sequence numbers, acknowledgements and credits
----------------------------------------------

The first sequenced flit after initialization carries SEQ 0, and SEQ increases by one, modulo 256, for
each new sequenced flit. A transmitter keeps every sequenced flit until it is acknowledged and has at
most 255 unacknowledged. The ACK field is cumulative: ACK n acknowledges every flit up to and
including n within the 255-flit window.

The receive buffers of a link hold 32 REQ, 32 SNP and 64 RSP messages and 64 DAT beats. Each CREDIT
field is the number of buffer slots that the receiver has freed since initialization plus the buffer
size, modulo 256. A transmitter may send a message of a channel only while the latest count received
from its partner, minus the number of messages of that channel it has sent, modulo 256, is above zero.
A slot is freed when the bridge takes the message from the link.

ACK, the CREDIT fields and CRC are filled in at every transmission of a flit, replays included, and
the receiver takes ACK and the credits from every flit with a good CRC, whether it is in sequence or
not. A replay therefore neither loses nor repeats an acknowledgement or a credit.

While it is up and ``s_phy_ready`` is high, a link sends a flit in every cycle from the fifth cycle
after it comes up or resumes after a retrain. In order of priority it sends a due NAK, a replayed
flit, a new CTRL or DATA flit when it has messages and credits for them, or an IDLE flit.

Errors and replay
-----------------

The receiver accepts a sequenced flit only when its CRC is good and its SEQ is the one expected. A flit
with a bad CRC is dropped entirely, including its ACK, credits and type, and opens an error episode. A
sequenced flit with a good CRC whose SEQ is 1 to 127 ahead of the expected one is dropped and also
opens an episode. A sequenced flit with a good CRC whose SEQ is 128 to 255 ahead, which in practice is
a duplicate from a replay, is dropped without a NAK, so a replay that crosses a NAK cannot start
another. An episode sends one NAK naming the expected sequence number and ends when that flit is
accepted. A NAK not yet sent when the episode ends is not sent. Every flit with a good CRC updates ACK
and the credits, in sequence or not.

A transmitter that receives a NAK naming n treats every flit before n as acknowledged and sends again
every flit from n onward, in order (go-back-N). A NAK naming a flit that is already acknowledged or
not yet sent is ignored. When ACK has not advanced for the replay timeout while flits are
unacknowledged, it replays from the oldest unacknowledged flit. The replay timeout is set in the
LINK_TIMEOUT register and defaults to 1,024 cycles, so a lost NAK costs time but never a flit.

The link counts every replay it starts. While it has no flit unacknowledged, it also counts every
period of the replay timeout in which no flit with a good CRC arrives, because an up partner sends a
flit in every cycle. The count returns to zero when ACK advances, and when a good flit arrives while
no flit is unacknowledged. When the count is eight and a ninth would be counted, the link retrains
instead. It stops sending, raises ``m_phy_retrain_req`` and holds it until ``s_phy_retrain_done``.
When the retrain succeeds, the link resumes by replaying from the oldest unacknowledged flit. The link
goes down when the retrain fails, when ``s_phy_retrain_done`` does not arrive within the retrain
timeout (default 4,096 cycles), when, after a successful retrain and before ACK advances, it would
retrain again (it then requests no second retrain), or when the bridge contains the link. Every
message is delivered exactly once and in order within its channel. There is no order between
channels. The two beats of one DAT message are sent one directly after the other on the DAT channel.

A link is down until ``rst``. A down link sends no flits and delivers nothing, and the bridge treats
its partner socket as lost (see Link down). A partner therefore sees a link that its bridge has
contained go silent, and goes down itself within ``18 x REPLAY + 2 x RETRAIN`` cycles. With one flit
in 1,000 corrupted at random, replays cost no more than 5% of the throughput of a clean link.

Initialization
--------------

After ``rst`` and from five cycles after ``s_phy_ready`` is high, each end sends an INIT flit in every
cycle. INIT and INIT_ACK carry SEQ 0, ACK 255, the credit fields 32, 32, 64 and 64 and a zero payload,
and are not sequenced. An end that has received an INIT or INIT_ACK with a good CRC sends INIT_ACK
instead of INIT. An end is up once it has sent an INIT_ACK and received an INIT_ACK with a good CRC,
or once it has received, after a good INIT or INIT_ACK, any other flit with a good CRC. The second
rule covers a partner that is already up because every one of its INIT_ACK flits was lost. Before a
good INIT or INIT_ACK every other flit is ignored. A bad flit after a good INIT or INIT_ACK opens an
error episode, whose NAK is sent once the end is up. An up end starts with SEQ 0, ACK 255, an empty
replay buffer and the credit counts at the buffer sizes, and accepts sequenced flits from SEQ 0.
INIT_ACK flits received while up are ignored. An INIT received while up or retraining means that the
partner has been reset, and the link goes down. A link whose partner is down never completes
initialization and never goes down by itself, so the bridge contains it after the link
initialization limit (see Reset of one bridge alone).

Within a flit, a channel takes at most two slots, its messages sit in consecutive slots in order and
slots are filled from slot 0. A channel that had a message and a credit but got no slot in the last
new flit goes first, and otherwise SNP, then RSP, then REQ. A freed receive slot appears in the credit
fields of flits on the wire two cycles after the bridge takes the message.

Link messages
-------------

A link message occupies one slot. Its fields:

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - bits
     - field
     - meaning
   * - 39:0
     - LINE
     - line address
   * - 47:40
     - TAG
     - the receiver's entry, ``{slice, 6-bit entry}``
   * - 55:48
     - SRC_TAG
     - the sender's entry, ``{slice, 6-bit entry}``
   * - 59:56
     - OP
     - opcode, which also fixes the channel
   * - 61:60
     - STATE
     - socket-level state, I = 0, S = 1, O = 2
   * - 62
     - ERR
     - the request failed
   * - 63
     - HIT (pending)
     - in SnpResp, the socket held the line when the snoop arrived

Every link message carries in LINE the line of its transaction, CompAck, WbGo and SnpResp included, so
a message can be told apart by its line as well as by its tags. A DAT message is two beats, each in
its own DATA flit with this data header:

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - bits
     - field
     - meaning
   * - 7:0
     - TAG
     - the receiver's entry
   * - 15:8
     - SRC_TAG
     - the sender's entry
   * - 19:16
     - OP
     - Data, SnpRespData or WbData
   * - 21:20
     - STATE
     - the granted state in Data, I in SnpRespData
   * - 22
     - ERR
     - error completion, in Data
   * - 23
     - CANCEL
     - cancelled, in WbData
   * - 24
     - BEAT
     - beat number
   * - 25
     - POISON
     - the beat is poisoned

A cancelled WbData is a single DATA flit holding beat 0 with CANCEL set and zero data, and it takes
one DAT credit. The requester is the socket that sends a request, and the home is the socket that
homes its line. Entries are remote tracker entries (RT), writeback buffer entries (WB), home tracker
entries (HT) and snoop handler entries (SH).

.. list-table::
   :header-rows: 1
   :widths: 16 6 8 14 12 12 32

   * - message
     - OP
     - VC
     - sender
     - TAG
     - SRC_TAG
     - STATE, ERR, HIT
   * - RdShared
     - 0
     - REQ
     - requester
     - 0
     - RT
     - 0
   * - RdUnique
     - 1
     - REQ
     - requester
     - 0
     - RT
     - 0
   * - WriteBack
     - 2
     - REQ
     - requester
     - 0
     - WB
     - 0
   * - Evict
     - 3
     - REQ
     - requester
     - 0
     - 0
     - 0
   * - SnpShared
     - 4
     - SNP
     - home
     - 0
     - HT
     - 0
   * - SnpUnique
     - 5
     - SNP
     - home
     - 0
     - HT
     - 0
   * - SnpInv
     - 6
     - SNP
     - home
     - 0
     - HT
     - 0
   * - Comp
     - 7
     - RSP
     - reserved
     - 
     - 
     - not sent, a received Comp is a protocol error
   * - WbGo
     - 8
     - RSP
     - home
     - WB
     - HT
     - 0
   * - CompAck
     - 9
     - RSP
     - requester
     - HT
     - RT
     - 0
   * - SnpResp
     - 10
     - RSP
     - snooped socket
     - HT
     - SH
     - STATE the socket keeps (I or S), HIT
   * - Data
     - 11
     - DAT
     - home
     - RT
     - HT
     - STATE granted (S or O), or I with ERR
   * - SnpRespData
     - 12
     - DAT
     - snooped socket
     - HT
     - SH
     - STATE I
   * - WbData
     - 13
     - DAT
     - requester
     - HT
     - WB
     - CANCEL in the data header

Home and requester protocol
---------------------------

All data passes through the home, and data sent by the home is always clean. A socket sends its
requests for one line to the home in the order in which its slice decided them, so that an Evict or
WriteBack and a later request of the same line arrive in that order. The home serves the requests of
one line one at a time in arrival order. The order between requests that arrive at the same time from
different links or from the home's own slices is free.

A socket escalates a request only when it holds no copy of the line (for ReadShared) or does not
hold it in O (for ReadUnique). It sends RdUnique for an escalated ReadShared when another request
for the same line is queued behind it in the socket at the time the message is sent, so that one
grant serves the whole queue. A request is queued from the second cycle after its lookup has been
decided, which is 10 cycles after it was on its REQ channel when its slice is otherwise idle, until
its transaction ends. A request that waits behind a home snoop which has passed the escalated
request is queued behind that request as well, and a contained core's request, which fails at once,
leaves the queue when it ends. A message is sent when the slice's remote side first offers it toward
the link layer or the socket's own home tracker, and from then on it keeps its op while it waits for
a slot or a credit.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - request at the home
     - home action
   * - RdShared
     - When a RdShared or RdUnique of another socket for the line is waiting at the home as the
       transaction starts, the home treats it as RdUnique. Otherwise it sends SnpShared to the owner,
       if another socket owns the line, and to its own clusters, and grants O when no other socket
       keeps the line and S otherwise.
   * - RdUnique
     - SnpUnique to the owner and to the home's own clusters, SnpInv to the other sharers, then Data
       granting O.
   * - WriteBack
     - WbGo. When the requester is still the owner, the WbData is written to memory and the requester
       is removed from the directory. Otherwise the WbData must be cancelled, and it is discarded.
   * - Evict
     - The requester is removed from the directory entry if it is listed. There is no answer.

A RdShared or RdUnique can come from a socket that the directory still lists, even as owner, when
the socket's last copy left without a socket Evict (see Snoops and answers). The home removes the
requester from the entry before it applies the table, so the entry sends the requester no snoop, and
a read that finds no other holder is served from memory, which is current because any dirty data of
the requester reached the home ahead of the read on the same REQ channel (see Races).

A socket also drops an Evict when eight Evicts of the same slice already wait for REQ credit toward
its home, as while the link to that home retrains, so that a home that takes no request never holds
back the Evicts for the other homes. The home then keeps listing the socket in the same way.

The home socket's own requests reach its home tracker without the link and are served by the same
rules, except that the home snoops its own clusters only for requests of other sockets, because the
requesting slice has already dealt with the local holders. The home's snoops of its own clusters go
through its snoop handler like those of any other home.

The home socket keeps a line of its own home in the bridge when its cores give it up while other
requests of theirs for it are queued, so that it does not ask its own home again. A read of such a
line that finds no core of the socket holding it may be filled from a line that the bridge kept,
with no message to the home, only while no home snoop of the line has started and no dirty data of
the line has left a core of the socket since the bridge received that line. The bridge gives a
clean kept line up when no request of the line is left in the socket, so whether such a read is
filled from a clean kept line or escalates is free. A line that came with a grant of O, or through the bridge while the socket held O, fills a
ReadUnique or ReadShared in E. One that came while the socket held S fills only a ReadShared, in S.
A WriteBack of a core that holds the line in M, whose data arrives while another request of the
line is queued behind it, sends no WriteBack to the home. The bridge keeps the dirty line, and the
next read of the line is filled from it in M. A home snoop that finds the dirty line kept in the
bridge is answered from it with SnpRespData.

On its cluster ports, a socket passes a home SnpShared on only to the single holder of a line that it
holds in O, because shared copies need no change, and passes a home SnpUnique or SnpInv on to every
holder as SnpInv, which brings back only dirty data. A socket answers a home snoop with SnpRespData,
STATE I, when it gives up dirty data, and with SnpResp carrying the state it keeps otherwise. For
SnpShared it keeps S when any core keeps a copy. For SnpUnique and SnpInv it keeps nothing. A socket
whose line waits in its writeback buffer answers from the buffer with SnpRespData and later sends the
WbData cancelled. The home writes every SnpRespData to memory.

The requester sends CompAck to the home after every Data, error completions included, and only after
the requesting core has sent its CompAck. The home keeps the line blocked, so that no later
transaction of the line starts, until it has received that CompAck and the write response of every
memory write it issued for the line. A later snoop therefore never overtakes data at any level, and
memory is never read before an earlier write of the line has completed.

Memory
======

The two AXI4 ports serve the lines of this socket's home memory. Port p serves the slices whose bit 0
is p. Every access is one line.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - signal
     - value
   * - ``AxADDR``
     - ``{l, 6'b0}``
   * - ``AxLEN``, ``AxSIZE``, ``AxBURST``
     - 1 (two beats), 5 (32 bytes), INCR
   * - ``AxID``
     - ``{slice, home tracker entry}``, 8 bits
   * - ``WSTRB``, ``WLAST``
     - all ones, set on beat 1
   * - ``WUSER``
     - the beat is poisoned
   * - ``AWUSER``
     - either beat of the line is poisoned
   * - ``RREADY``, ``BREADY``
     - always high out of reset

Each ID has at most one read and one write outstanding. The bridge accepts read data interleaved
between IDs, with the beats of one burst in order. It issues a read of a line only after the write
response of every earlier write of that line has arrived, so memory needs no ordering between its read
and write channels. A read that would only be used after the response is not enough, because memory
may serve it before the write. A read beat with RRESP SLVERR or DECERR is poisoned and logged in the
MEM class, and a read beat with RUSER set is poisoned and logged in the POISON class. EXOKAY is
treated as OKAY. A write response other than OKAY is logged in the MEM class and has no other effect.
Memory has no timeout.

Registers
=========

The register port is an APB4 slave on ``clk``. It completes every access with no wait states, except
while ``rst`` is asserted, when PREADY, PSLVERR, PRDATA and ``irq`` are low. It answers with PSLVERR
for an address that is not in the map, for a write with PSTRB other than ``4'hF`` and for a write that
is refused. An address that is not a multiple of four is not in the map. A write to a RO register is
refused. A refused write changes nothing. PPROT is ignored. Reserved bits read as zero and ignore
writes.

.. list-table::
   :header-rows: 1
   :widths: 16 18 10 18 38

   * - offset
     - name
     - access
     - reset
     - content
   * - 0x000
     - ID
     - RO
     - 0x4B4D_0100
     - [31:16] 0x4B4D, [15:8] major version 1, [7:0] minor version 0
   * - 0x004
     - PARAM
     - RO
     - 0x0008_4430 + socket
     - [1:0] SOCKET, [7:4] LINKS 3, [11:8] CLUSTERS 4, [15:12] SLICES 4, [19:16] CORES 8
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] SWEEP_DONE, [1] HOME_OPEN, [6:4] LINK_UP, [10:8] LINK_DOWN, [18:16] CLEANUP_DONE
   * - 0x010
     - TO_CORE
     - RW
     - 16,384
     - [19:0] timeout of entries waiting on a core, in cycles
   * - 0x014
     - TO_SNOOP
     - RW
     - 24,576
     - [19:0] timeout of home tracker entries waiting on a socket
   * - 0x018
     - TO_REQ
     - RW
     - 32,768
     - [19:0] timeout of entries waiting on a home
   * - 0x01C
     - LINK_TIMEOUT
     - RW
     - 0
     - [15:0] REPLAY (0 means 1,024), [31:16] RETRAIN (0 means 4,096), in cycles, for all links
   * - 0x020
     - SCRUB
     - RW
     - 1,024
     - [23:0] cycles between two scrub reads in each slice, 0 stops the scrubber
   * - 0x024
     - HOLD
     - RW
     - 128
     - [15:0] link-down hold in units of 4,096 cycles, 0 is refused
   * - 0x028
     - LINK_ENABLE
     - RW
     - 0x7
     - [2:0] one bit per link, clearing a bit contains the link
   * - 0x030
     - IRQ_ENABLE
     - RW
     - 0
     - [11:0] one bit per error class
   * - 0x034
     - IRQ_STATUS
     - RW1C
     - 0
     - [11:0] set when an error of the class is logged
   * - 0x040
     - CONTAIN_CORE
     - RO
     - 0
     - [31:0] bit ``8c+k``: core k of cluster c is contained
   * - 0x044
     - CONTAIN_LINK
     - RO
     - 0
     - [2:0] CONTAINED, [6:4] BY_TIMEOUT, [10:8] BY_INIT, [14:12] BY_SOFTWARE
   * - 0x050
     - INJECT
     - RW
     - 0
     - [0] ARM, [1] TARGET, [2] DOUBLE, [5:4] SLICE, [7:6] CLUSTER, [13:8] BIT
   * - 0x060
     - PERF_CTRL
     - RW
     - 0
     - [0] RUN, [1] CLEAR (write 1, reads 0)
   * - 0x064
     - PERF_CYCLES
     - RO
     - 0
     - cycles counted while RUN is set
   * - 0x070 + 4k
     - PERF_LOOKUP k
     - RO
     - 0
     - lookups made for requests of cluster port k while RUN is set
   * - 0x100 + 16n
     - LOG_STATUS n
     - RW1C
     - 0
     - [0] VALID, [1] OVERFLOW, [31:16] COUNT
   * - 0x104 + 16n
     - LOG_ADDR_LO n
     - RO
     - 0
     - line address bits 31:0 of the first error of class n
   * - 0x108 + 16n
     - LOG_ADDR_HI n
     - RO
     - 0
     - [7:0] line address bits 39:32
   * - 0x10C + 16n
     - LOG_INFO n
     - RO
     - 0
     - source of the first error of class n

STATUS bit SWEEP_DONE is set when the initialization sweep has ended and HOME_OPEN when the home
tracker serves requests (see Reset). LINK_UP and LINK_DOWN show the link layers, and CLEANUP_DONE is
set for a contained link once the home has finished removing it from the directory.

LINK_ENABLE serves systems and testbenches with fewer than four sockets. Clearing bit k contains link
k at once and sets its BY_SOFTWARE bit, and a contained link is no longer waited for by HOME_OPEN.
Setting a bit that is clear is refused, because containment lasts until ``rst``. A testbench that
connects only some links clears the other bits during the initialization sweep. Clearing a bit is a
configuration change and not an error, so it is logged in no class (neither LINK_DOWN nor CONTAIN) and
sets no IRQ_STATUS bit, even when the link was up and goes down. Data that the containment loses is
logged in POISON as for any lost link. The clearing shows only in CONTAIN_LINK (CONTAINED and
BY_SOFTWARE) and in STATUS LINK_DOWN. The partner of a link that was up loses it as for any down link
and logs that loss itself.

TO_CORE, TO_SNOOP and TO_REQ must satisfy ``TO_CORE >= 4,000``, ``TO_SNOOP >= TO_CORE + 4,000`` and
``TO_REQ >= TO_SNOOP + 4,000``. A write that would break any of the three is refused, so limits are
raised outermost first and lowered innermost first.

INJECT arms one array error. ARM is cleared by the hardware when the error has been injected. A
write to INJECT in the cycle of that injection takes effect after the clear, so a write that sets
ARM then arms the next error. The error goes into the next entry whose content the bridge changes in
the selected array (TARGET 0 the snoop filter of CLUSTER in SLICE, TARGET 1 the directory of SLICE),
that is the way named by the next snoop filter update or directory update there, whatever its set.
Ways that a read-modify-write writes back unchanged, the writes of the initialization sweep and the
write-back of a corrected entry are not chosen. The chosen entry is stored with bit BIT inverted,
and with bit ``BIT+1`` (modulo the entry width) inverted too when DOUBLE is set. The error is found
by a read of the entry before the entry is written again. Bits are numbered over the whole entry as
in ``kmr_defs.vh``, from bit 0 of the tag up to the check bits at the top. A write with BIT not
below the entry width of the build (44 for the snoop filter and 37 for the directory, or 51 and 44
with ``KMR_SMALL``) is refused.

PERF_LOOKUP k counts every snoop filter lookup made for a request of port k, first lookups and
repeated lookups alike. CLEAR sets PERF_CYCLES and every PERF_LOOKUP to zero.

Each error class n has a log of four registers. COUNT counts every error of the class and stops at
65,535. The first error sets VALID and records its line address and its source. The line address is
that of the line concerned for DIR_CE, DIR_UE, TIMEOUT, MEM and POISON (for poisoned data from a
cluster or a link, the line of the transaction that receives it) and zero for the other classes. An
error while VALID is set sets OVERFLOW and changes nothing else but COUNT. Several errors of one class
can arrive in the same cycle, from different sources or from one source, for example two entries in
error found by one read of a set, or protocol errors that two checks of one slice find at once. Each
of them is counted, and they are taken one after the other in an order that is not specified, so an
empty log records one of them and sets OVERFLOW. Writing 1 to VALID clears the whole log of the
class. Every logged error sets its class bit in IRQ_STATUS, and ``irq`` is high while any bit is set
in both IRQ_STATUS and IRQ_ENABLE.

.. list-table::
   :header-rows: 1
   :widths: 6 14 46 34

   * - n
     - class
     - logged event
     - LOG_INFO fields
   * - 0
     - SF_CE
     - a corrected single-bit error in a snoop filter entry, found by a lookup, an update or the
       scrubber
     - SLICE, CLUSTER, SET
   * - 1
     - SF_UE
     - an uncorrectable snoop filter entry
     - SLICE, CLUSTER, SET
   * - 2
     - DIR_CE
     - a corrected single-bit error in a directory entry
     - SLICE, SET
   * - 3
     - DIR_UE
     - an uncorrectable directory entry
     - SLICE, SET
   * - 4
     - LINK_REPLAY
     - a received flit dropped for a bad CRC or for a sequence number other than the expected one (a
       duplicate included), or a replay started other than the replay that resumes a link after a
       retrain
     - LINK, DETAIL
   * - 5
     - LINK_RETRAIN
     - a retrain requested
     - LINK
   * - 6
     - LINK_DOWN
     - a link layer gone down
     - LINK
   * - 7
     - PROTOCOL
     - a message or credit that breaks this specification, on a cluster port or a link
     - CLUSTER for an error at a cluster port, SLICE for one that a slice finds (a link message is
       checked by the slice that its TAG names)
   * - 8
     - TIMEOUT
     - a tracker entry timed out
     - SLICE, DETAIL, and the CLUSTER and CORE or the LINK waited for
   * - 9
     - MEM
     - an AXI error response
     - SLICE, DETAIL, PORT
   * - 10
     - POISON
     - poisoned data received, or data lost and poisoned by containment
     - DETAIL, with SLICE and PORT (memory), CLUSTER (cluster), LINK (link) or SLICE (data lost)
   * - 11
     - CONTAIN
     - a core or a link contained
     - DETAIL, with LINK or with CLUSTER and CORE

LOG_INFO fields, each valid for the classes that the table gives: [1:0] SLICE, [3:2] CLUSTER, [6:4]
CORE, [8:7] LINK, [25:14] SET, [27:26] DETAIL and [28] PORT (the AXI port). No class carries a way
number, and bits 13:9 read as zero. DETAIL gives the timeout level for TIMEOUT (0 core, 1 socket, 2
request), 0 for a CRC or sequence drop and 1 for a replay in LINK_REPLAY, 0 for a read and 1 for a
write in MEM, 0 for a core and 1 for a link in CONTAIN, and the source in POISON (0 memory, 1 cluster,
2 link, 3 data lost).

Reset
=====

While ``rst`` is asserted every port is idle. The bridge asserts no valid, returns no credit, takes no
transfer and holds PREADY low, and every link sends no flits. When ``rst`` falls, the bridge clears
its snoop filter and directory arrays (the initialization sweep). The sweep ends no later than 4,096
cycles after ``rst`` falls. Until it ends, the cluster ports return no credits and the bridge takes no
message from the links. The links may complete their initialization during the sweep.

When the sweep ends, SWEEP_DONE is set and each cluster port returns its initial credits one per
cycle. A request sent in the first cycle in which the cluster holds a credit completes normally. The
home tracker opens (HOME_OPEN) when every link is up or disabled through LINK_ENABLE. When a link is
contained in any other way first (it went down, timed out or reached the initialization limit), the
home opens at the later of two points instead: every link is up or contained, and HOLD has passed
since the sweep ended. Until the home opens, requests for lines homed by this socket wait. A link that
is not up 65,536 cycles after the sweep ends is contained (BY_INIT) as if it had gone down. Requests
for lines of another socket wait for their link to come up, or complete with an error once it is
contained.

A socket's clusters are reset together with its bridge, and so are the memory controllers behind its
AXI ports. They keep their contents, but no response to a request made before the reset may arrive
after it, because the bridge uses every AXI ID again from the first cycle after ``rst`` falls. A
retrain request (``m_phy_retrain_req``) falls when ``rst`` is asserted, also before
``s_phy_retrain_done`` has answered it. The registers are accessible from the first cycle after
``rst`` falls, also during the sweep.

Errors, poison and containment
==============================

Poison
------

Every 256-bit beat carries a poison bit on the cluster ports, on the links and to memory. A poisoned
beat stays poisoned wherever it is copied, and a line is never unpoisoned by merging. Poison enters
from AXI read errors and RUSER, from poisoned beats received from a cluster or a link, and from
containment, which poisons data that it cannot vouch for. The bridge logs the POISON class when it
receives a poisoned beat from memory, a cluster or a link, and when containment poisons data. A
poisoned line is granted as usual. An error completion (ERR set) differs in that it grants no state
and both beats are poisoned.

Timeouts
--------

Only entries that wait directly on a core or on another socket have a timeout. Each counts the cycles
for which it has waited for its current answer and starts again from zero when the answer arrives. A
wait begins when the entry starts to wait, which is no later than the cycle in which the bridge sends
the snoop, grant, WbGo or request that the answer belongs to, and it begins again with every answer
that the entry receives, each data beat included. The count advances in steps of 256 cycles, so an
entry times out no earlier than its limit and no later than its limit plus 512 cycles after its wait
began.

.. list-table::
   :header-rows: 1
   :widths: 12 14 30 44

   * - level
     - limit
     - entries and what they wait for
     - on expiry
   * - core
     - TO_CORE
     - transaction table entries waiting for a core's snoop answer, CompAck or WbData
     - the core is contained and the entry completes as if the core had answered
   * - socket
     - TO_SNOOP
     - home tracker entries waiting for a socket's snoop answer, CompAck or WbData
     - the link to that socket is contained
   * - request
     - TO_REQ
     - remote tracker entries waiting for Data, writeback buffer entries waiting for WbGo from
       another socket
     - the link to the home is contained

Because each limit exceeds the next inner one by at least 4,000 cycles, a stalled core is contained by
the socket that holds it, and the entries waiting on it from further out see an error answer, not a
timeout. A timeout is logged in the TIMEOUT class with its level. A containment is logged in the
CONTAIN class.

Contained cores
---------------

A contained core receives no more snoops. Where the bridge would snoop it, the bridge answers for it
as if the core had given up the line. When the socket holds the line in O and the contained core was
its only holder in the socket when the operation decided its snoops, the core is taken to have held
it dirty, and the answer carries two poisoned beats. A snoop the core was already sent is completed
in the same way. A read that receives the line from another holder is filled with it, and the
contained core's made-up answer then carries no data. A read in the socket that waited for the
contained core's data or forward completes with an error fill. A missing
CompAck of a contained core is taken as received, and a missing WbData as two poisoned beats, which go
home like any written-back line. A contained core is expected to stay silent, and one that later
forwards data to another core is outside this specification. Reads from a contained core complete with
an error fill, and its WriteBacks and Evicts with Comp and ERR. A core stays contained until ``rst``.

The port sends a contained core no SNP message after the first cycle in which its CONTAIN_CORE bit is
set. A snoop that was built for the core but had not yet left the port is withdrawn and answered for
the core as above. A fill to the core whose beat 0 leaves the port after that first cycle is an error
fill, with ERR set, STATE I and both beats poisoned, however it was decided.

Requests of a contained core complete at their decision and change no snoop filter state. They do
not wait behind other operations on their line or for a home snoop. A request that still waits in
one of these ways, or for a snoop filter way, when its core is contained is decided again at once and
completes in the same way.

A read that was decided before its requester was contained completes with an error fill if the first
beat of its fill has not left by then, and its CompAck is made up. A forward or dataless grant is
still sent as decided. The core is taken to hold the line that the read granted it, so a later snoop
of the line is answered for it as above, and the line goes home poisoned if the socket holds it in O
and no other core holds it.

When the core has sent the SnpRespData or WbData header and is contained before all its beats have
arrived, the missing beats are made up as poisoned beats and used as the core's. The requester is then
filled in the state that the answer gives, and a home snoop answer or writeback carries the poisoned
beats. A missing WbData is taken as cancelled, and nothing goes home, when the WriteBack was decided
after a snoop had taken the line from the core. Every line that containment poisons is logged once in
the POISON class as lost data.

The bridge takes every later RSP up message of a contained core and drops it, which it can tell from
CORE. A DAT up beat carries no core, so a beat of a contained core is dropped by its ID while the
operation that waited for it is still open. A beat that the core sends after that operation has ended
is outside this specification.

Link down
---------

A link is contained when its link layer goes down, when it does not come up after reset, or when an
entry waiting on it times out. The bridge then treats the partner socket as lost until ``rst``. It
takes the link down if it is still up, drops every message received from it, and the link layer drops
every message sent to it.

As a requester, the socket completes every transaction bound for the lost home at once. Reads receive
error fills, and writebacks drop their data, which is logged as lost. New requests for lines of the
lost home complete with error fills, even when the line is cached in the socket. The socket walks its
snoop filters and invalidates every line homed at the lost socket that a snoop filter way holds,
dropping any dirty data and logging it as lost. The walk ends within ``4,096 + 2M + 32K`` cycles of
the last containment, where M is the larger of W and P. W is the number of snoop filter ways in S or
O that hold a line of a lost home, counted over the four clusters in the slice that has the most. P
is the largest number of copies (core and line pairs) held in one cluster, and K the largest number
of such ways in one set index of one slice, over its four clusters. W is at most 163,840, P at most
131,072 and K at most 80, so the walk ends within 334,336 cycles whatever the snoop filters hold.

Lines that only a broadcast way's count covers (see Array errors) have no known address, so the walk
cannot snoop them. It leaves the broadcast way and its count as they are. A core may therefore keep
such a line of the lost home until it evicts it, and its own requests for the line complete with
error fills as above.

As a home, the socket waits for HOLD (524,288 cycles by default), which covers the detection of the
failure at the far end and the far end's walk. HOLD must be at least
``18 x REPLAY + 2 x RETRAIN + 4,096`` cycles, with the effective values of the LINK_TIMEOUT fields,
and a write to HOLD or LINK_TIMEOUT that breaks this is refused. The reset value also covers the walk
of a far end whose clusters are full. A smaller value is safe only when
``18 x REPLAY + 2 x RETRAIN + 4,096 + 2M + 32K`` stays within it, with M and K taken as above over
the other sockets. Until HOLD expires, a transaction that needs an answer from the lost socket (a snoop answer,
CompAck or WbData) completes at once, the requester receiving an error
completion, and changes no directory state. It does not wait for the answers of live sockets, but its
line stays blocked until they have arrived and any dirty data in them has been written to memory. A
read whose grant the home has already sent when its requester is lost is not such a transaction. Its
grant is recorded as if the CompAck had arrived, because the requester may have written the line, so
the clean-up walk poisons the line when the grant was O. A RdShared for a line that the lost socket
holds only in S is granted S without a snoop of the lost socket. When HOLD expires, the home walks its
directory, removes the lost socket from every entry and writes two poisoned beats to memory for every
line that the lost socket owned, keeping each such line blocked until its write response.
CLEANUP_DONE is set when the walk ends.

The other sockets keep running throughout.

Reset of one bridge alone
-------------------------

A reset of one bridge, with its clusters, while the other sockets run is a socket failure for the
others. The reset bridge's links send INIT, so each partner link goes down and the partner contains
the reset socket as for a down link. The reset bridge completes its sweep. Its links never complete
initialization, because their partners are down, and after 65,536 cycles it contains all three
(BY_INIT). A link toward which one of its own requests has waited for TO_REQ is contained earlier by
that timeout (BY_TIMEOUT, see Timeouts), because the wait of a request begins when it is taken, also
while its link is not up. Its home tracker opens by the rule of Reset, so at the later of that containment and HOLD
after the sweep, by which time every other socket has invalidated its copies of this socket's lines.
It then serves its own home lines to its own cores from memory, and requests for lines of other
sockets complete with error fills.

Lines that another socket held dirty when the reset came are lost. Their memory keeps older data,
which the reset socket cannot tell apart and does not poison. After a reset of one bridge alone, the
contents of that socket's home memory are therefore undefined until software has rewritten them. The
reset socket rejoins the others only at a reset of the whole system.

Array errors
------------

A single-bit error in a snoop filter or directory entry is corrected in use, the corrected entry is
written back and the error is logged. The scrubber reads one set in every slice every SCRUB cycles,
covering all four clusters' snoop filter sets of that index and the directory set of the same index,
and treats what it finds in the same way. A pass steps through the directory set numbers of the
slice (4,096, or 32 with ``KMR_SMALL``) and reads each snoop filter set twice.

Scrubbing yields to requests at every value of SCRUB. A scrub read falls due SCRUB cycles after the
previous one fell due and takes a snoop filter lookup slot that no home snoop, request or link-down
walk lookup wants. Once it has waited 15 cycles it goes ahead of requests and walk lookups, though
never ahead of a home snoop. The directory read of the same set waits for a cycle in which no
directory lookup is offered, and once it has waited 14 cycles it is taken after at most one more
lookup. When requests are offered in every cycle, scrubbing therefore takes no more than one
snoop filter lookup slot and one directory slot in 16 cycles. A waiting read delays the next one only
if it is still waiting when that one falls due, and the next read then follows it at once. Apart from
the slots taken by home snoops and by the walks of a contained link, and from cycles in which a lookup
is held for its set or the directory is closed for a repair, a pass ends within
``4,095 x max(SCRUB, 16) + 31`` cycles after its first read falls due (65,551 cycles at SCRUB 1 and
4,193,311 at the reset value), or ``31 x max(SCRUB, 16) + 31`` cycles with ``KMR_SMALL``.

A snoop filter entry with an uncorrectable error has lost its line, so the cores of its cluster may
hold a line that no entry covers. Each snoop filter set has at most one broadcast way (state 3),
whose tag bits 7:0 hold a count of such lost lines, with the other tag bits and the presence vector
zero. Lost entries are counted when the set is next rewritten, which follows at once when a lookup
or the scrubber has seen them. When the set has a readable broadcast way, every uncorrectable way is
freed and the count increases by the number of uncorrectable ways. Otherwise the lowest-numbered
uncorrectable way becomes the broadcast way, with that number as its count, and the other
uncorrectable ways are freed. Two ways of one set that become uncorrectable together therefore give
one broadcast way with count 2, and three or more found in one rewrite set the count to 255. A way
that is written whole in the same rewrite is not counted. A broadcast way is never chosen as a
victim, and a count that reaches 255 stays at 255. A broadcast way that becomes uncorrectable loses
its count. Because a double error changes at most two bits, a lost way whose bits 36:8 differ from
those of a broadcast way (state 3, the presence vector and tag bits 26:8 zero) in at most two places
may have been the broadcast way. When a set without a readable broadcast way has such a lost way,
the new broadcast way takes the count 255 whatever the number of lost ways, so the set keeps it
until reset. The rule looks only at the bits as read, so a free way or an entry with few bits set in
36:8 that takes a double error can also saturate its set. Such a set broadcasts on every miss until
reset, which costs snoops but loses no line. No release is defined for it, because its lost way
cannot be told from a lost broadcast way. An operation on a line that misses every valid way of a
set with a broadcast way treats every core of that cluster as a possible holder, and so does one
whose lookup saw an uncorrectable way in the set, which has no broadcast way for it until the
rewrite. Before it goes on, it sends SnpInv for the line to all eight cores of the cluster (a
broadcast snoop). Dirty data found in this way goes home as a WriteBack of the socket. When a core
answers with HIT and no other cluster tracks the line, the socket gives up its last copy and sends
Evict for a line of another home, except when the operation is itself a home snoop, whose answer
reports it. A snoop filter eviction whose line misses a set with a broadcast way or an uncorrectable
way in any cluster sends no Evict, because a core of that cluster may still hold the line, and the
home keeps listing the socket. The count falls by one once for each broadcast snoop that finds its line, which is a
broadcast snoop that receives at least one answer with HIT from a core of the cluster, however many
cores answer with HIT. It also falls by one when a WriteBack of a line that no valid way covers
brings data that is not cancelled. An Evict of such a
line makes a broadcast snoop of its own, so that an Evict that lost its entry to an earlier snoop
releases nothing. The core that sent the Evict no longer holds the line and answers that snoop
without HIT, so its own copy lowers no count. Increases and decreases are applied in the order in
which they reach the set, so none is lost when two meet. The broadcast way is freed when its count
reaches zero. Each line that the count covers is therefore cached in no core of the cluster once it
is released.

The directory recovers in the same way, with a count in tag bits 7:0 of its broadcast way (state 3)
that saturates in the same way. There the bits compared are 29:8, which are zero in a broadcast way
apart from the state. A home transaction for a line that misses every valid way of a
directory set with a broadcast way first sends SnpInv to all three other sockets. The count falls
by one once for each such transaction that finds its line, which means that at least one of those
sockets answers with HIT or with dirty data, however many of them answer. Answers of the home's own
clusters, which the directory does not track, never lower the count. A WriteBack of such a line
whose data is not cancelled lowers it by one, and an Evict never lowers it. The way is reused only
when the count reaches zero. An uncorrectable entry in a way that a home transaction holds is freed
and not counted, because that transaction writes the whole entry of its line when it ends. DIR_UE
logs the line of the request lookup that finds the entry when the tag bits of the entry as read
differ from that line's tag in at most two places, and otherwise the line that the set and those tag
bits give. The second can differ from the lost line where the error changed tag bits, but SET is
always that of the entry.

Races
=====

Operations on one line are ordered per slice and, across sockets, by the home. The table gives the
outcome wherever two operations can meet on one line or one resource.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - case
     - outcome
   * - a forward is in flight inside a cluster when a home SnpInv arrives
     - The forward is a local operation, so the snoop waits until the requester's CompAck and then
       invalidates the line, taking it from the requester. The requester's read returns the value
       forwarded to it.
   * - a home snoop arrives before a request's lookup, or while the request waits for a snoop
       filter way
     - The snoop passes the request and runs first. The request then looks the line up again and
       sees the snoop's effect.
   * - a home snoop arrives while requests that were looked up before it wait behind another
       operation on the line
     - Every such request that the socket can serve without the home is served before the snoop,
       in arrival order. These are a ReadShared while a core of the socket holds the line, a
       ReadUnique while the socket holds it in O, a read of a line of this home that the bridge
       fills from a line it keeps (see Home and requester protocol), and an Evict or WriteBack
       after which a read of the socket was queued. Another Evict or WriteBack waits for the
       snoop. A
       read needs the home only when no core of the socket holds the line and the bridge keeps no
       line that can fill it. Such a read does not hold the snoop, which passes it and the
       requests behind it, and requests that arrive after the snoop wait for it.
   * - a snoop filter eviction selects a line
     - Only a line with no operation in progress is chosen. A request for the line that arrives during
       the back-invalidation waits for it and then sees the line gone.
   * - a home snoop meets a snoop filter eviction of its line
     - The snoop waits for the back-invalidation and then snoops the holders left in the other
       clusters of the socket as usual. Dirty data found by the eviction was the socket's only copy,
       and the snoop is answered from the eviction's data.
   * - a home snoop meets a core's WriteBack before WbGo
     - A WriteBack that was looked up before the snoop, with a read of the socket queued behind
       it, is served first, as above. The snoop then takes the line from the read that received it
       or from the bridge, where a line of another home may already wait in the writeback buffer
       (below). Any other WriteBack waits for the snoop, the snoop takes the dirty line from the
       core, the core later sends its WbData cancelled, and the socket sends no WriteBack.
   * - a home snoop arrives between WbGo and the WbData of a core
     - The WriteBack is a local operation until its data arrives, so the snoop waits and then takes
       the data from the bridge's buffer.
   * - a home snoop meets a socket WriteBack waiting for WbGo
     - The snoop is answered from the writeback buffer with the data. The home later answers the
       WriteBack with WbGo and discards the cancelled WbData.
   * - a socket WriteBack reaches the home before a request of another socket
     - The home writes the data to memory and keeps the line blocked until the write response. The
       next transaction then reads memory or snoops as the directory gives.
   * - a directory eviction back-invalidates a line while a socket's request for it is on its way
     - The SnpInv passes the escalated request in that socket and invalidates its copies. The home
       then serves the request as a miss with Data.
   * - a ReadUnique from S escalates while a home snoop for the line arrives
     - The snoop waits until the request's own invalidations have been answered, then passes the
       request. The requester is invalidated too, and the grant later brings data in E.
   * - two clusters of one socket and a remote socket request one line
     - The two local requests are served one after the other in arrival order. The first escalates,
       as RdUnique when the second is already queued, and the second is served inside the socket. The
       remote socket's request is served at the home before or after the socket's escalation,
       depending on arrival, and its snoop waits for the socket's local operations queued before it.
   * - requests wait for a way in a full snoop filter set while home snoops for their lines arrive
     - Snoops pass waiting requests, which look their lines up again when a way is released.
   * - two requests allocate in one snoop filter set in consecutive cycles
     - The second is held one cycle and sees the first one's way, so they take different ways.
   * - a snoop follows a request for the same line by one cycle
     - The snoop sees the request's operation and is ordered behind or around it as above.
   * - a snoop of a line reaches a core after the core has sent Evict of it
     - The core answers as a core in I, without HIT, and the snoop goes on as if the core had not held
       the line (see Snoops and answers). The Evict later removes the core from the snoop filter entry
       if the snoop has not already done so, and the core receives Comp.
   * - a core requests a line whose dirty data waits in the socket's writeback buffer
     - The request escalates behind the WriteBack on the same REQ channel. The home completes the
       WriteBack, including its memory write, before it serves the request.
   * - a home snoop meets an eviction that waits for a writeback buffer entry
     - The snoop takes the data from the eviction's buffer, and the eviction ends without a writeback.
   * - a socket's Evict of a line and a later request of that socket for it
     - Both travel on the REQ channel of one link, and the home serves them in that order.
   * - a stale Evict reaches the home after the home's snoop removed the socket
     - The directory no longer lists the socket, and the Evict changes nothing.
   * - a grant and a snoop for a later home transaction of the line
     - They cannot meet, because the home starts the next transaction only after the CompAck.
   * - two home snoops for one line at one socket
     - They cannot meet, because the home runs one transaction per line.
   * - a request from the home's own cores and one from a link arrive together at the home
     - The order is free, and the home serves them one after the other.
   * - a write of dirty data and a later read of the same line at memory
     - The read is issued only after the write response.
   * - two slices compete for one AXI port, or several message sources for one link channel or one
       cluster channel
     - The order is free. Arbitration is round robin, and no channel waits for another.
   * - an uncorrectable error in the snoop filter entry of a line with an operation in progress
     - The entry joins the broadcast way at once, and the operation's later updates to it are dropped.
       The line is then covered by the count until a broadcast snoop finds it. This does not apply when
       the operation's own update writes the whole entry, which then replaces it and is not counted.
   * - remote reads of different lines need a way of one directory set while every way of the set
       belongs to a line with a home transaction in progress
     - The reads are given ways in the order in which they first found the set full, and a read
       that needs a way of the set while earlier ones wait is given one after them. When a freed
       way still holds a line, that line is back-invalidated first. Requests that hit in the
       directory, reads of the home's own clusters, WriteBacks and Evicts never wait for a way.
   * - an uncorrectable error in the directory entry of a line with a home transaction in progress
     - The way is freed and not counted, and the transaction writes the line's whole entry when it
       ends.

Performance
===========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - requirement
   * - idle intra-cluster forward
     - a SnpFwdShared or SnpFwdUnique appears on the SNP channel no more than 14 cycles after the
       cycle in which its request was on the REQ channel, with the bridge otherwise idle
   * - lookup rate
     - with every port offering a request in every cycle, conflict-free random addresses and a mix
       whose data the ports, links and memory can carry, PERF_LOOKUP k is at least 90% of PERF_CYCLES
       for each port k
   * - completion bound
     - with no injected faults, every request receives its completion (fill, forwarded data, Comp or
       WbGo) within 4,000 cycles of being sent
   * - link errors
     - with one flit in 1,000 corrupted, throughput is at least 95% of a clean run

Throughput, for the link error figure, is the number of requests completed per cycle by all cores of a
four-socket system, from the start of a burst of fixed-seed random traffic until its last completion.
Every core issues the same number of operations over a pool of 64 hot lines (16 homed at each socket),
and every direction of every link corrupts one flit in 1,000 at random, flits in the middle of data
included. The corrupted bursts are compared with clean bursts of the same shape on fresh pools in the
same run. The number of flits that each link direction delivers per cycle is reported with it.

The remote line rate is the number of fills per cycle that the cores of one socket receive for lines
of the three other homes, counted over 4,000 cycles after a warm-up of 3,000 cycles. Every core of
that socket issues ReadShared for lines that no core holds, spread over all homes and slices, and
keeps at most 16 lines by Evict, while the other sockets issue nothing. The remote trackers are sized
for about 1.3 lines per cycle, and the measured rate is reported against that figure. It is not a
requirement of its own.

The completion bound assumes an environment in which a core answers a snoop within 4 cycles, a
forwarded line reaches its requester within 6 cycles of the snoop, a core sends CompAck within 2
cycles of its last fill beat, the PHY delivers a flit 8 cycles after it is sent, and memory returns
read data and write responses within 60 cycles.
