.. ============================================================================
.. interface.rst : ports, formats and behaviour of dsl_top
.. ============================================================================

#######################################
Dardanelles-SUL Interface Specification
#######################################

.. sectnum::
   :depth: 2

===========================
Overview
===========================

Dardanelles-SUL joins one scale-up port of an accelerator to a switch port. Local AXI5 requests
that hit an outbound window are split into messages, packed into 128-byte flits and carried over
a link layer that delivers every flit exactly once and in order to the switch port. Messages from
the switch are steered to the outbound tracker (responses), the inbound executor (requests from
peers) or the management agent. The link layer (sequence numbers, CRC, replay, credits) runs hop
by hop between the controller and its switch port. The transaction layer (tags, ordering,
responses) runs end to end between accelerators, which are identified by a 10-bit node ID.

The block is shown in the following diagram.

.. code-block:: text

      AXI5 subordinate          AXI5 manager             APB4, irq
             |                        |                       |
     +---------------+        +---------------+       +---------------+
     |  dsl_ob_axi   |        |  dsl_ib_exe   |       |  dsl_csr      |
     |  dsl_ob_trk   |        |               |       |  dsl_mgt      |
     +---------------+        +---------------+       +---------------+
       |REQ       ^RSP          ^REQ      |RSP          ^MGT      |MGT
       v          |             |         v             |         v
     +-------------------------------------------------------------------+
     |  transmit   dsl_tx_pack -> dsl_tx_rply         credits  dsl_crd   |
     |  receive    dsl_rx_chk  -> dsl_rx_unpk         link     dsl_lnk   |
     +-------------------------------------------------------------------+
             |                    ^                         ^  |
             v                    |                         |  v
       PCS transmit          PCS receive                 PCS control

The controller runs on one clock (clk, 480 MHz, period 2.083 ns) with one active-low asynchronous
reset (rst_n). Every port, the PCS flit interface, both AXI5 ports and the APB4 port, is
synchronous to clk. There is no clock-domain crossing inside the block. The release of rst_n is
synchronized inside the block. Let E0 be the first rising edge of clk at which rst_n is sampled
high. The release takes effect at E1, the next rising edge after E0, and in this document "the
first cycle after reset" is the cycle that begins at E1. Registers first leave their reset
values at E2.

All numbers in this document are clock cycles of clk unless a unit is given. Register fields are
named as in the register map (for example TMO_TICK and ABORT_BOUND).

===========================
Ports
===========================

Every valid/ready pair transfers when both are high at a rising edge of clk. A sender holds
valid and its payload stable until the transfer. No output depends combinationally on an input.

Clock and reset
===============

The clock and reset ports are listed in the following table.

========  =========  =====  ==============================================================
Name      Direction  Width  Description
========  =========  =====  ==============================================================
clk       in         1      Clock, 480 MHz
rst_n     in         1      Asynchronous reset, active low, release synchronized inside
========  =========  =====  ==============================================================

PCS transmit
============

The PCS transmit ports are listed in the following table. They carry one flit per cycle at
most, and the PCS may hold pcs_tx_ready low at any time.

============  =========  =====  ==========================================================
Name          Direction  Width  Description
============  =========  =====  ==========================================================
pcs_tx_valid  out        1      A flit is presented
pcs_tx_ready  in         1      The PCS takes the flit
pcs_tx_flit   out        1024   Flit, byte i on bits [8i+7:8i]
============  =========  =====  ==========================================================

PCS receive
===========

The PCS receive ports are listed in the following table. They have no ready. The controller
takes every flit presented while pcs_locked is high and ignores pcs_rx_valid while pcs_locked
is low.

=============  =========  =====  =========================================================
Name           Direction  Width  Description
=============  =========  =====  =========================================================
pcs_rx_valid   in         1      A received flit is presented for one cycle
pcs_rx_flit    in         1024   Flit, byte i on bits [8i+7:8i]
pcs_rx_uncorr  in         1      The FEC found the flit uncorrectable (valid with
                                 pcs_rx_valid only)
=============  =========  =====  =========================================================

PCS control
===========

The PCS control ports are listed in the following table.

===========  =========  =====  ===========================================================
Name         Direction  Width  Description
===========  =========  =====  ===========================================================
pcs_enable   out        1      Request to the PCS to train and run
pcs_retrain  out        1      Request to retrain the PCS
pcs_locked   in         1      The PCS is aligned and moving flits
===========  =========  =====  ===========================================================

The PCS control protocol is as follows.

* pcs_enable is high in every link state except DISABLED, and low in reset. While it is high
  the PCS trains and runs. When it falls, the PCS stops and drops pcs_locked.
* pcs_locked is high while the PCS is aligned and moving flits in both directions. The PCS
  presents received flits only while pcs_locked is high.
* pcs_retrain rises when the controller requests a retrain (section 4.9) and stays high until
  pcs_locked is sampled low or the link leaves RETRAIN. The PCS answers by dropping pcs_locked
  and raising it again when it has retrained. The retrain of one end also drops pcs_locked at
  the other end.
* The controller starts no flit while pcs_locked is low. A flit already presented on
  pcs_tx_flit when the lock drops may stay presented until the PCS takes it after relock, and
  the link layer tolerates such a flit.

AXI5 subordinate
================

The subordinate port receives requests from local compute and DMA. Data is 1024 bits wide,
addresses 48 bits and IDs 8 bits. The write channels are listed in the following table.

===============  =========  =====  =======================================================
Name             Direction  Width  Description
===============  =========  =====  =======================================================
s_axi_awid       in         8      Write ID
s_axi_awaddr     in         48     Write address
s_axi_awlen      in         8      Beats minus one
s_axi_awsize     in         3      Bytes per beat, log2
s_axi_awburst    in         2      FIXED, INCR or WRAP
s_axi_awlock     in         1      Exclusive access
s_axi_awcache    in         4      Memory attributes, carried to the target
s_axi_awprot     in         3      Protection, carried to the target
s_axi_awqos      in         4      Quality of service, carried to the target
s_axi_awatop     in         6      Atomic operation, zero for a plain write
s_axi_awvalid    in         1      Write address valid
s_axi_awready    out        1      Write address ready
s_axi_wdata      in         1024   Write data
s_axi_wstrb      in         128    Byte strobes
s_axi_wlast      in         1      Last beat
s_axi_wvalid     in         1      Write data valid
s_axi_wready     out        1      Write data ready
s_axi_bid        out        8      Response ID
s_axi_bresp      out        2      Response status
s_axi_bvalid     out        1      Response valid
s_axi_bready     in         1      Response ready
===============  =========  =====  =======================================================

The read channels are listed in the following table.

===============  =========  =====  =======================================================
Name             Direction  Width  Description
===============  =========  =====  =======================================================
s_axi_arid       in         8      Read ID
s_axi_araddr     in         48     Read address
s_axi_arlen      in         8      Beats minus one
s_axi_arsize     in         3      Bytes per beat, log2
s_axi_arburst    in         2      FIXED, INCR or WRAP
s_axi_arlock     in         1      Exclusive access
s_axi_arcache    in         4      Memory attributes, carried to the target
s_axi_arprot     in         3      Protection, carried to the target
s_axi_arqos      in         4      Quality of service, carried to the target
s_axi_arvalid    in         1      Read address valid
s_axi_arready    out        1      Read address ready
s_axi_rid        out        8      Read ID (AWID for atomics that return data)
s_axi_rdata      out        1024   Read data
s_axi_rresp      out        2      Response status
s_axi_rlast      out        1      Last beat of the burst
s_axi_rvalid     out        1      Read data valid
s_axi_rready     in         1      Read data ready
===============  =========  =====  =======================================================

The port accepts W beats only after their AW has been accepted. It may interleave R beats of
different IDs at piece boundaries (section 5.2) and does not offer Read_Interleaving_Disabled.

AXI5 manager
============

The manager port issues the requests of peers into the local network-on-chip. The write channels
are listed in the following table.

===============  =========  =====  =======================================================
Name             Direction  Width  Description
===============  =========  =====  =======================================================
m_axi_awid       out        8      Write ID (section 2.7)
m_axi_awaddr     out        48     Write address, the remote address of the request
m_axi_awlen      out        8      Beats minus one
m_axi_awsize     out        3      Bytes per beat, log2, from the request header
m_axi_awburst    out        2      Always INCR
m_axi_awlock     out        1      Always 0
m_axi_awcache    out        4      From the request header
m_axi_awprot     out        3      From the request header
m_axi_awqos      out        4      From the request header
m_axi_awatop     out        6      From the request header, zero for plain writes
m_axi_awvalid    out        1      Write address valid
m_axi_awready    in         1      Write address ready
m_axi_wdata      out        1024   Write data
m_axi_wstrb      out        128    Byte strobes, from the request's byte mask
m_axi_wlast      out        1      Last beat
m_axi_wvalid     out        1      Write data valid
m_axi_wready     in         1      Write data ready
m_axi_bid        in         8      Response ID
m_axi_bresp      in         2      Response status
m_axi_bvalid     in         1      Response valid
m_axi_bready     out        1      Response ready
===============  =========  =====  =======================================================

The read channels are listed in the following table.

===============  =========  =====  =======================================================
Name             Direction  Width  Description
===============  =========  =====  =======================================================
m_axi_arid       out        8      Read ID (section 2.7)
m_axi_araddr     out        48     Read address, the remote address of the request
m_axi_arlen      out        8      Beats minus one
m_axi_arsize     out        3      Bytes per beat, log2, from the request header
m_axi_arburst    out        2      Always INCR
m_axi_arlock     out        1      Always 0
m_axi_arcache    out        4      From the request header
m_axi_arprot     out        3      From the request header
m_axi_arqos      out        4      From the request header
m_axi_arvalid    out        1      Read address valid
m_axi_arready    in         1      Read address ready
m_axi_rid        in         8      Read ID
m_axi_rdata      in         1024   Read data
m_axi_rresp      in         2      Response status
m_axi_rlast      in         1      Last beat of the burst
m_axi_rvalid     in         1      Read data valid
m_axi_rready     out        1      Read data ready
===============  =========  =====  =======================================================

A request with remote address A, byte count N and size S (the AxSIZE of the originating burst)
is issued as one INCR burst with AxADDR = A, AxSIZE = S and
AxLEN = ((A mod 2^S) + N + 2^S - 1) / 2^S - 1. Write strobes are the request's byte mask. An
atomic is issued as one beat with AWADDR as carried in the request, AWSIZE = S and AWATOP as
carried, and its write strobes cover the whole container. The port may present the W beats of
a write before its AW has been accepted, as AXI allows, so the network-on-chip must accept W
ahead of AW.

Manager IDs
===========

The IDs at the manager port follow the rule in the following table, where src is the 10-bit
source node ID of the request and ctx is the 7-bit number of the inbound context that holds it.

=======================  ===========================================================
Request                  ID
=======================  ===========================================================
WR, WRP (AW)             AWID = {1'b0, src[6:0] ^ {4'b0000, src[9:7]}}
RD (AR)                  ARID = {1'b0, src[6:0] ^ {4'b0000, src[9:7]}}
ATM, every type (AW)     AWID = {1'b1, ctx[6:0]}, R and B return on this ID
=======================  ===========================================================

A network-on-chip may rely only on the following properties of the rule.

* Every plain write and every read of one source uses one ID.
* WR, WRP and RD use IDs with bit 7 clear.
* Every ATM, one with atop 0 included, uses an ID with bit 7 set that no other outstanding
  transaction uses, as AXI5 requires for atomics.

B responses map back to their contexts through one FIFO of contexts per AWID, and R data through
one FIFO of contexts per ARID.

APB4
====

The register port is listed in the following table.

============  =========  =====  ==========================================================
Name          Direction  Width  Description
============  =========  =====  ==========================================================
apb_psel      in         1      Select
apb_penable   in         1      Access phase
apb_pwrite    in         1      Write
apb_paddr     in         16     Byte address
apb_pwdata    in         32     Write data
apb_pstrb     in         4      Write byte strobes
apb_pprot     in         3      Protection, ignored
apb_pready    out        1      Access complete
apb_prdata    out        32     Read data
apb_pslverr   out        1      Error, as stated in the register map
============  =========  =====  ==========================================================

An access may take wait states. The testbench must accept any number. A write takes effect at the
rising edge where psel, penable and pready are all high.

Interrupt
=========

The interrupt port is listed in the following table.

======  =========  =====  ================================================================
Name    Direction  Width  Description
======  =========  =====  ================================================================
irq     out        1      Level from a flop, high while IRQ_STATUS and IRQ_ENABLE share a set bit
======  =========  =====  ================================================================

===========================
Flits and messages
===========================

Flit layout
===========

A flit is 1024 bits (128 bytes). Byte i of the flit is bits [8i+7:8i] of pcs_tx_flit and
pcs_rx_flit. The flit is divided as in the following table.

==========  ============  ===================================================================
Bytes       Bits          Field
==========  ============  ===================================================================
0 to 3      [31:0]        Flit header, little-endian
4 to 123    [991:32]      Body of fifteen 8-byte quanta, quantum i on bits [32+64i+63:32+64i]
124 to 127  [1023:992]    CRC-32, little-endian
==========  ============  ===================================================================

Multi-byte fields are little-endian throughout. Bit k of a quantum is bit 32+64i+k of the flit.

Flit header
===========

The header fields are listed in the following table.

===========  =======  ======================================================================
Field        Bits     Meaning
===========  =======  ======================================================================
kind         [0]      0 DATA (sequenced, replayable), 1 CTRL (unsequenced)
seq          [10:1]   Sequence number of a DATA flit, zero in a CTRL flit
ack          [20:11]  Last sequence number received in order
nak          [21]     Replay requested from ack + 1
credit VC    [23:22]  VC whose credits are returned: 0 none, 1 REQ, 2 RSP, 3 MGT
credit cnt   [31:24]  Message credits returned for that VC
===========  =======  ======================================================================

The ack and nak fields are written when the flit enters the transmitter's five-flit output
queue, one cycle after its select, so a replayed flit carries the ack current at its replay. The
credit fields of a DATA flit are stored with it for replay and replayed unchanged, so a credit
return is delivered exactly once. The credit fields of a CTRL flit are zero and are ignored by
the receiver.

CRC
===

The CRC is the IEEE 802.3 CRC-32 as computed by zlib over bytes 0 to 123, stored little-endian in
bytes 124 to 127. Bit k of the CRC value is flit bit 992 + k. A flit is checked in Python as
follows.

.. code-block:: python

    good = zlib.crc32(flit[0:124]) == int.from_bytes(flit[124:128], "little")

A flit is CRC-good when its CRC matches and pcs_rx_uncorr was low with it.

CTRL flits
==========

A CTRL flit carries link control in its body and is never stored for replay. Quantum 0 of its
body is common to all types and is listed in the following table. Bits not listed are zero.

================  =========  ================================================================
Field             Bits       Meaning
================  =========  ================================================================
type              [3:0]      1 IDLE, 2 PARAM, 3 RESUME
state             [6:4]      Sender's link state (section 4.1)
epoch             [15:8]     Sender's link epoch
peer epoch seen   [23:16]    Latest epoch the sender has received from its peer, 0 if none
magic             [63:48]    0xD51C
================  =========  ================================================================

IDLE flits carry ack-only, NAK and keepalive information and have no further fields. A PARAM
flit carries the link parameters in quantum 1, listed in the following table (bit positions of
the body).

================  =========  ================================================================
Field             Bits       Meaning
================  =========  ================================================================
version           [71:64]    1
capabilities      [79:72]    0
free REQ slots    [88:80]    Free receive slots advertised for the REQ VC
free RSP slots    [97:89]    Free receive slots advertised for the RSP VC
free MGT slots    [106:98]   Free receive slots advertised for the MGT VC
================  =========  ================================================================

A RESUME flit repeats the ack of its own header in quantum 1, bits [73:64], and carries its
round bit in bit 74 and its echo bit in bit 75 (section 4.9). Every other quantum of a CTRL flit
body is zero. A receiver ignores a CTRL flit whose magic is wrong or whose type is not listed.

The link epoch is an 8-bit value. Each entry to PARAM takes the next epoch (previous + 1, with
255 followed by 1). The first epoch after reset is 1. The value 0 means "no epoch".

Messages
========

A message is one or more header quanta followed by zero or more data quanta. Bit positions of a
message count from bit 0 of its first quantum, and quantum q holds message bits [64q+63:64q].
Quantum 0 of every message holds the fields in the following table.

================  =========  ================================================================
Field             Bits       Meaning
================  =========  ================================================================
opcode            [5:0]      Message type, bits [5:4] are the VC
len               [11:6]     Total message length in quanta, header included
dst_id            [21:12]    Destination node ID
src_id            [31:22]    Source node ID
================  =========  ================================================================

Every header carries its total length, and a parser finds the next message without a tag lookup.
An all-zero quantum is padding. The opcodes are listed in the following table.

============  ======  =====  ==============================================================
Opcode        Value   VC     Message
============  ======  =====  ==============================================================
RD            0x10    REQ    Read
WR            0x11    REQ    Write of every byte in the range
WRP           0x12    REQ    Partial write with byte mask
ATM           0x13    REQ    Atomic
RD_RSP        0x20    RSP    Read response
WR_RSP        0x21    RSP    Write response (WR, WRP and AtomicStore)
ATM_RSP       0x22    RSP    Atomic response with data (AtomicLoad, AtomicSwap, AtomicCompare)
MGT_REQ       0x30    MGT    Management request
MGT_RSP       0x31    MGT    Management response
MGT_NTF       0x32    MGT    Notification
MGT_NTF_ACK   0x33    MGT    Notification acknowledgement
============  ======  =====  ==============================================================

A request or response carries at most 256 bytes, all within one 256-byte-aligned block. Data
quanta cover the 8-byte-aligned range of the message's bytes, with byte lanes matching address
lanes.
For a byte range starting at address A with N bytes, the first data quantum holds the bytes at
addresses (A & ~7) to (A & ~7) + 7, and the number of data quanta is as follows.

.. code-block:: text

    nq = ((A mod 8) + N + 7) / 8   (integer division)

Bytes of a data quantum that lie outside the range are not specified, and a receiver ignores
them.

Request messages
================

A request has two header quanta (a 128-bit header). Its fields beyond quantum 0 are listed in
the following table.

================  ===========  ==============================================================
Field             Bits         Meaning
================  ===========  ==============================================================
tag               [39:32]      Requester's tag index
gen               [43:40]      Requester's tag generation
nbytes - 1        [51:44]      Bytes in the range minus one
atop              [57:52]      AWATOP as received, 0 for RD, WR and WRP
size              [60:58]      AxSIZE of the originating AXI burst
prot              [63:61]      AxPROT
addr              [111:64]     Remote byte address of the first byte of the range
cache             [115:112]    AxCACHE
qos               [119:116]    AxQOS
(zero)            [127:120]    Zero
================  ===========  ==============================================================

The request lengths and data are given in the following table.

========  =================  ===============================================================
Opcode    len                Data
========  =================  ===============================================================
RD        2                  None
WR        2 + nq             Every byte of [addr, addr + nbytes) is written
WRP       2 + nq + 4         Data quanta, then 4 quanta of byte mask for the whole 256-byte
                             block (mask bit j is byte j of the block, bits outside the range
                             are zero)
ATM       2 + nq             The AXI W beat's bytes of the atomic's container
========  =================  ===============================================================

An atomic is one AXI beat. Its container is the 2^size bytes at the address with its low size
bits cleared, and nbytes = 2^size. The data quanta cover the container, and addr carries the AXI
address unchanged (for AtomicCompare it can point to either half of the container). RD and the
data-returning atomics (AtomicLoad, AtomicSwap, AtomicCompare) carry a read tag. WR, WRP and
AtomicStore carry a write tag.

Response messages
=================

A response has one header quantum. Its fields beyond quantum 0 are listed in the following
table. The dst_id of a response is the requester and the src_id is the responder.

================  ===========  ==============================================================
Field             Bits         Meaning
================  ===========  ==============================================================
tag               [39:32]      Tag of the request
gen               [43:40]      Generation of the request
status            [45:44]      0 OKAY, 2 SLVERR, 3 DECERR
offset            [53:46]      Address bits [7:0] of the first byte of the request's range
(zero)            [63:54]      Zero
================  ===========  ==============================================================

The response lengths are given in the following table.

==========  ===================================  ==============================================
Opcode      len                                  Data
==========  ===================================  ==============================================
RD_RSP      1 + nq, or 1 on an error status      The requested bytes
WR_RSP      1                                    None
ATM_RSP     1 + nq, or 1 on an error status      The container bytes of the target's R beat
==========  ===================================  ==============================================

The first data quantum of a response belongs at quantum offset[7:3] of the 256-byte block, so
nq = len - 1 and the data are placed without looking up the tag. For an atomic, offset is the
container's address bits [7:0].

Management messages
===================

Every management message is five quanta (len = 5): four header quanta and one value quantum. Its
fields beyond quantum 0 are listed in the following table.

================  ===========  ==============================================================
Field             Bits         Meaning
================  ===========  ==============================================================
path              [32]         1 path addressed, 0 ID addressed
op                [35:33]      0 READ, 1 WRITE, 2 CWRITE, 3 RESET
status            [37:36]      0 OK, 1 FAILED, 2 DENIED, 3 BADADDR (zero in requests)
(zero)            [47:38]      Zero
tid               [63:48]      Transaction ID, copied into the response
manager           [95:64]      Manager ID of the requester (nonzero)
paddr             [111:96]     Parameter address, equal to the register byte address
(zero)            [127:112]    Zero
route length      [135:128]    Number of valid route bytes, at most 15
route             [255:136]    Route bytes, route byte k on bits [136+8k+7:136+8k]
value             [319:256]    Value, a 32-bit register value on bits [287:256], upper bits 0
================  ===========  ==============================================================

Section 10 gives the meaning of the operations, statuses and routes.

Packing rules
=============

A DATA flit body holds the continuation of the message in progress, if any, at quantum 0,
followed by new messages. Three packing rules apply at both ends of a link, the switch port
included.

1. A message starts only if its whole header fits in the current body (REQ 2 quanta, RSP 1,
   MGT 4).
2. At most one message of each VC starts in a flit.
3. At most one message of each VC completes in a flit.

Messages never interleave. A message that does not complete in its flit fills the body to its
end and continues at quantum 0 of the next DATA flit. A DATA flit with an empty body is sent only
when no message is in progress. Padding quanta may only fill the rest of a body after the last
message in it. A parser that meets an all-zero quantum where a message would start skips the
rest of the body. The placement of messages within these rules is free, and a receiver must
accept any placement that obeys them.

Message errors
==============

A receiver checks every message against the formats and packing rules of this section. Each
message that fails is counted on CNT_MALFORMED, and what follows depends on how much of it can
be parsed, as given in the following table.

==========================================================  ======================================
Error                                                       Outcome
==========================================================  ======================================
Opcode not listed, len shorter than the header of its VC,   The rest of the body is skipped, and
or a header that does not fit in the body where it starts   the next DATA flit is parsed from
                                                            quantum 0 as a new message start. No
                                                            credit is returned.
A second start or a second completion of one VC in a        The later message is dropped, and no
flit (packing rule 2 or 3)                                  credit is returned for it.
Request whose len does not match its opcode and nbytes,     Answered with an error response
whose range crosses its 256-byte block, or an ATM with      (section 5.9, step 2). The slot is
size above 5 or nbytes other than 2^size                    freed when the response is queued.
Response that is a WR_RSP with len other than 1, carries    Its tag completes with SLVERR if tag,
status 1 (EXOKAY), carries data with an error status,       gen and src_id match (section 5.4),
carries no data with status OKAY (RD_RSP, ATM_RSP), or      and otherwise it is dropped as stale.
has data past quantum 31 of its block                       The credit is returned.
Management message with len other than 5                    Dropped without a response. The slot
                                                            is freed and its credit returned.
==========================================================  ======================================

A credit that is not returned stays missing from the peer's counter for that VC until the next
link session. The conservation rule of section 4.6 therefore holds for a peer that keeps the
rules of this section.

===========================
Link layer
===========================

The link layer runs between the controller and its switch port. The switch port follows every
rule of this section, and the same text defines the PCS-and-switch model.

Link states
===========

The link states are listed in the following table. The state is visible in the link status
register and in the state field of every CTRL flit.

=========  =====  ===========================================================================
State      Code   Meaning
=========  =====  ===========================================================================
DISABLED   0      Link off, pcs_enable low, no flit sent
WAIT_PCS   1      pcs_enable high, waiting for pcs_locked
PARAM      2      Parameter handshake, PARAM flits only
UP         3      Handshake done, DATA flits allowed once the peer is known to be UP
RETRAIN    4      PCS retrain and resume handshake, sequence numbers, replay contents and
                  credits kept
=========  =====  ===========================================================================

The transitions are listed in the following table. A transition out of DISABLED needs the link
enable bit LINK_CTRL.EN set. Clearing it moves the link from any state to DISABLED.

===========  ===========  ======================================================================
From         To           Condition
===========  ===========  ======================================================================
DISABLED     WAIT_PCS     LINK_CTRL.EN is set (its reset value is 1)
WAIT_PCS     PARAM        pcs_locked is high and, after reset, the quiet period (section 4.11)
                          has ended
PARAM        WAIT_PCS     pcs_locked falls
PARAM        UP           Handshake step 3 done (section 4.2), the firewall clear sweep and the
                          loss clean-up done. This is an attach event.
UP           RETRAIN      The replay run limit is reached (section 4.8), or pcs_locked falls
                          while the peer is known to be UP or a resume is in progress
                          (section 4.9)
RETRAIN      UP           Resume handshake done (section 4.9)
UP, RETRAIN  WAIT_PCS     Loss (section 4.10). This is a detach event.
any          DISABLED     LINK_CTRL.EN is cleared. From UP or RETRAIN this is a loss and a
                          detach event.
===========  ===========  ======================================================================

Every entry to PARAM takes a new link epoch, clears the receiver (next expected sequence 0, ack
1023) and the transmitter (next sequence 0, replay contents discarded), and captures the free
receive slots for the advertisement (section 4.6). The link is "UP with DATA allowed" from the
cycle the peer is known to be UP until it leaves UP. New AXI requests are sent only then.

Parameter handshake
===================

In PARAM a side sends a PARAM flit on entry, at once when it records a new peer epoch, and
otherwise every PARAM_INTERVAL cycles, counted from its previous PARAM flit. Each PARAM flit
carries the side's epoch, the latest peer epoch it has received (0 if none), its state and its
captured free slots. The handshake has three steps.

1. Side A sends PARAM flits with its epoch eA.
2. Side B receives one, records eA and A's free slots, and from then on sends PARAM flits with
   peer epoch seen = eA.
3. A side that holds the peer's parameters and receives a PARAM or IDLE flit from the peer with
   sender epoch equal to the recorded peer epoch and peer epoch seen equal to its own epoch goes
   to UP.

A side in UP keeps sending PARAM flits (now with state UP) at the interval until it knows that
the peer is UP. The peer is known to be UP when a CRC-good CTRL flit arrives from it with state
UP, sender epoch equal to the recorded peer epoch and peer epoch seen equal to the own epoch, or
when a CRC-good DATA flit arrives in UP. An IDLE flit whose state field is not UP does not show
that the peer is UP. No DATA flit is sent before the peer is known to be UP.
A side in UP that receives a PARAM flit with the current epochs answers at once, with an IDLE
flit when it knows the peer is UP and otherwise with a PARAM flit (state UP). Both are sent as
urgent CTRL (section 4.5). A lost UP flit is thereby repaired within one interval.

A side in PARAM records the sender epoch and parameters of every CRC-good PARAM flit it
receives, whatever its peer epoch seen, and a newer epoch replaces the one recorded before. Only
a flit whose peer epoch seen equals the own epoch completes step 3.

A side going UP loads its transmit credit counters from the peer's advertised free slots. A side
in UP or RETRAIN that receives a PARAM flit whose sender epoch differs from the recorded peer
epoch knows that the peer has restarted, and declares a loss at once.

Sequence numbers and acknowledgement
====================================

DATA flits are numbered modulo 1024, starting at 0 in every link session. At most 256 DATA flits
are unacknowledged (the window). The transmitter stops sending new DATA flits while 256 are
unacknowledged.

The receiver accepts a DATA flit in UP or RETRAIN when it is CRC-good and its seq equals the
next expected value. An accepted flit is delivered to the transaction layer exactly once, in
order, and the receiver's ack becomes its seq. DATA flits received in any other state are
discarded without effect.

The ack and nak fields are applied from the following flits, and from no others:

* every CRC-good DATA flit received in UP or RETRAIN, including discarded duplicates and flits
  discarded after an error,
* every CRC-good CTRL flit whose sender epoch equals the recorded peer epoch and whose peer epoch
  seen equals the own epoch.

Acks are cumulative. An ack a frees every unacknowledged flit up to and including a. An ack that
lies outside the range from the oldest unacknowledged flit minus one to the newest sent flit is
stale and is ignored. The acks a side sends never move backwards within a session.

Ack policy
==========

Every flit carries in its header the ack that is current when the header is written, which is
when the flit enters the transmitter's five-flit output queue, one cycle after its select. An ack
counts as placed then, because a flit in the queue is dropped only at a loss, which ends the
session. Once new DATA flits have been accepted since the last ack was placed, an ack-only IDLE
CTRL flit is sent in the first cycle in which the transmitter has no other flit to send, so a
one-way stream is acknowledged within a cycle or two.

Two registers bound the coalescing while the transmitter cannot place any flit. While
pcs_tx_ready is low, flits can still enter the output queue, each placing the ack, until it holds
five. After a cycle in which no flit was selected, an ack-only flit is placed ahead of new DATA
flits if ACK_COAL[7:0] or more DATA flits have been accepted since the last ack was placed, or if
the unsent ack has waited ACK_COAL[15:8] cycles without a flit being placed. While DATA flits are
leaving, each of them carries the ack and no ack-only flit is forced.

Transmit order and keepalive
============================

When several flits are ready, the transmitter sends them in the order of the following table.

========  ==================================================================================
Order     Flit
========  ==================================================================================
1         Urgent CTRL: NAK, PARAM, RESUME, and the IDLE answer to a PARAM
2         Replayed DATA flits
3         Ack-only IDLE forced by the ACK_COAL count or timer
4         New DATA flits
5         Ack-only IDLE in a free cycle, keepalive IDLE
========  ==================================================================================

In UP and RETRAIN, a keepalive IDLE CTRL flit is sent when no flit has been taken by the PCS for
256 cycles. A healthy idle link therefore never reaches the loss limit.

Credits
=======

Link credits are counted in messages, one credit per message of any length, per VC. The receive
slots of the controller are given in the following table.

=====  ======  ==============================================================================
VC     Slots   A slot is freed when
=====  ======  ==============================================================================
REQ    128     A read's AR has entered the 4-entry AR queue of the manager port, a write's or
               atomic's line has been read from the inbound data memory into a W buffer, or
               the request's error response has been queued
RSP    256     The response has been written into the tracker (also when it is dropped)
MGT    4       The management agent has consumed the message
=====  ======  ==============================================================================

A transmitter consumes one credit of the message's VC when the message's first quantum is placed
in a flit, and sends a message only while it holds a credit for it. A receiver returns credits in
the credit fields of DATA flit headers when slots are freed. One flit returns credits of one VC,
at most 255 of them. Pending returns of several VCs are served round robin. When returns are
pending and no other DATA flit is leaving, an otherwise empty DATA flit is sent to carry them (in
UP with DATA allowed only). Because returns travel in sequenced DATA flits, they survive replay
and retrain unchanged.

On every entry to PARAM a side captures its free receive slots per VC (slots minus occupied)
once. These counts are repeated unchanged in every PARAM flit of that epoch. Every slot freed
after the capture is returned through DATA flit credit fields after the link is UP, and returns
that were pending at the capture are cleared by it. A side loads its transmit counters from the
peer's advertisement when it goes UP, and clears them on a loss. Credits are never negative.
Within a session, for each VC, the peer's counter plus the messages in flight plus the occupied
slots plus the credits not yet returned equals the number of slots.

Receive errors and NAK
======================

The receiver enters the discard condition in UP or RETRAIN when a flit is presented that is not
CRC-good, or when a CRC-good DATA flit has a seq ahead of the expected value (a sequence gap).
On entering the discard condition it requests one NAK. The NAK is an IDLE CTRL flit with nak = 1
and the current ack, sent as urgent CTRL. While discarding, the receiver drops every DATA flit
until the expected seq arrives CRC-good, which ends the condition. No further NAK is sent while
the condition lasts. A lost NAK is repaired by the peer's replay timer.

A CRC-good DATA flit whose seq lies up to 256 behind the expected value is a duplicate. It is
discarded and an ack is scheduled. A DATA flit whose seq is between 256 and 767 ahead cannot be
sent by a correct peer and is treated as a sequence gap. CRC-good CTRL flits are processed in
the discard condition as in any other.

Three event counters record these cases (section Event counters of the register map). CNT_CRC
counts every presented flit that is not CRC-good. CNT_SEQ counts every CRC-good DATA flit with a
seq ahead of the expected value received in UP or RETRAIN, both the one that starts the discard
condition and each one dropped while it lasts. CNT_DUP counts every duplicate.

Replay
======

The transmitter replays go-back-N from the oldest unacknowledged flit when a NAK arrives with
flits outstanding, or when REPLAY_TMO cycles pass without ack progress while flits are
outstanding. The replay timer restarts at every ack progress and at the start of every replay.
A replay resends the flits in sequence order with their stored bodies and credit fields and the
current ack. Outside UP, and while a retrain request is pending, replay triggers are ignored and
the replay timer is frozen. The resume handshake then replays from the oldest unacknowledged flit
(section 4.9).

A NAK that arrives during a replay restarts the replay only if the flit it asks for (its ack
plus one) has already been resent in the current round. Otherwise the replay in progress
continues, because it will resend that flit anyway. Every ack, including the one in a NAK, is
applied before this decision.

The replay triggers (NAK or timer) are counted from the last ack progress. When a trigger would
be the RETRAIN_LIMIT-th in a row without ack progress, the transmitter requests a retrain
instead of a replay. A RETRAIN_LIMIT of 0 disables the request. The decided rules for lost acks,
lost NAKs and NAK during replay are those checked by the replay model in the protocol model
results.

Retrain and resume
==================

A side enters RETRAIN from UP when the replay run limit is reached, in which case it raises
pcs_retrain, or when pcs_locked falls in UP, because a retrain of the other end also drops the
local lock. Sequence numbers, replay contents and credit counters are kept. Flits in flight on
the channel are lost.

The round bit is 0 at every entry to PARAM, and every entry to RETRAIN from UP toggles it, so the
first retrain of a session is round 1. After pcs_locked rises again, each side sends a RESUME flit
at once and then every PARAM_INTERVAL cycles, counted from its previous RESUME flit. Its fields are
given in section 3.4. The echo bit is set once the sender holds a RESUME of its round from the
peer, and it is cleared when the sender goes UP. The resume handshake has three steps, built like
the parameter handshake.

1. Side A sends RESUME flits with state RETRAIN, its round and echo = 0.
2. Side B, in RETRAIN of the same round, receives one with the session's epochs, applies its
   ack and from then on sends RESUME flits with echo = 1. Its first one is sent at once.
3. A side in RETRAIN that receives a RESUME of its own round with the session's epochs and
   either echo = 1 or state UP applies its ack, goes to UP and replays from its oldest
   unacknowledged flit in the same cycle.

A side that went UP in step 3 has a resume in progress until it receives a RESUME of its round
with state UP, a CTRL flit with the session's epochs and state UP, or a CRC-good DATA flit.
During that time it keeps sending RESUME flits (state UP, echo = 0) at the interval, and answers
a RESUME of its round with state RETRAIN at once. Acks are applied from RESUME flits only when both epoch fields
match the session. The receiver accepts DATA flits in RETRAIN as in UP.

Two rules bring together sides that are in different rounds. The rounds of the two sides never
differ by more than one retrain, so the single round bit tells them apart.

* A side in UP that receives a RESUME of the other round with state RETRAIN and the session's
  epochs enters RETRAIN with the sender's round and echo = 1, and answers at once.
* A side in RETRAIN whose echo bit is set and that receives a RESUME of the other round with
  state RETRAIN and the session's epochs takes the sender's round. Its peer went UP on the echo
  and entered RETRAIN again before its UP-marked RESUME flits arrived, typically because
  pcs_locked fell again. The side applies the ack, keeps echo = 1 and answers with a RESUME flit
  at once. Its retrain count goes on. A side in RETRAIN whose echo bit is clear ignores a RESUME
  of the other round.

pcs_locked falling again in RETRAIN restarts the wait for lock. The round, the echo bit and the
retrain count are kept.

RETRAIN_TMO bounds the whole retrain, whatever rounds the peer starts. Let t_R be the first
cycle in RETRAIN after the link left UP. The retrain count is 0 in t_R and grows by one in every
later cycle in RETRAIN. Neither a lock drop nor a round taken from the peer restarts it. Only a
return to UP ends the count, and the next entry to RETRAIN from UP starts a new one at 0. If the
link is still in RETRAIN in the cycle after the first cycle in which the count is at least
RETRAIN_TMO, it declares a loss in that cycle. RETRAIN_TMO is compared in every cycle. With an
unchanged RETRAIN_TMO the link is therefore in RETRAIN for at most RETRAIN_TMO + 2 cycles, from
t_R to t_R + RETRAIN_TMO + 1, and in WAIT_PCS from cycle t_R + RETRAIN_TMO + 2, in which
lnk_loss and lnk_detach are high. The other loss conditions (section 4.10) can end the retrain
earlier.

A side that went UP from PARAM and does not yet know that the peer is UP has sent and accepted
no DATA flit in the session, so there is nothing to resume. pcs_locked falling then leaves it in
UP. It sends nothing until the lock returns and then goes on with its PARAM flits at the
interval. Entering RETRAIN here would strand a peer that is still in PARAM, because a side in
PARAM ignores RESUME flits.

Loss, attach and detach
=======================

A loss is declared on any of the following conditions:

* 1,024 consecutive cycles without a CRC-good flit, counted in PARAM, UP, and RETRAIN while
  pcs_locked is high,
* the retrain count reaching RETRAIN_TMO (section 4.9). It counts the cycles since the first
  RETRAIN cycle after UP, and only a return to UP restarts it,
* LINK_CTRL.EN cleared in UP or RETRAIN,
* a PARAM flit with a new sender epoch received in UP or RETRAIN.

pcs_locked falling in PARAM is not a loss. It returns the link to WAIT_PCS without an event, and
the next entry to PARAM takes a new epoch. The loss limit reached in PARAM also returns the link
to WAIT_PCS without a detach event, so a side whose peer restarted re-enters PARAM with a new
epoch. PARAM_INTERVAL must therefore be below 1,024. PARAM and RESUME flits leave at least 3
cycles apart, so a PARAM_INTERVAL below 3 acts as 3. The interval counts from the cycle in which
the previous flit was due, so a flit held at pcs_tx while pcs_tx_ready is low shortens the gap
after it by the cycles it was held. A loss from UP or RETRAIN moves the link to WAIT_PCS (or
DISABLED) and is a detach event. Entering UP from PARAM is an attach event. Both events are
counted and can raise irq.

A loss resets both directions to a message boundary. The transmitter drops any message whose
start has been sent and every queued request, response and management message, each whole.
Queued responses and management messages are flushed at once, and the tags of dropped requests
complete with SLVERR, one per cycle (section 5.7). A request message that was queued or
partly sent at the loss is never sent after it, and its tag is reported for completion exactly
once. A request whose last quantum was handed to the link layer before the loss is not dropped,
and its tag completes by timeout or abort. Every response that the transmitter has taken from
the inbound executor and not handed whole to the link layer is counted on CNT_EXE_STALE (at
most four per loss, added within two cycles). The transmitter takes no response in the cycle of
the loss, so a response offered then is dropped and counted by the inbound executor. Replay
contents are discarded. The receiver clears its pipeline at the loss and drops any partly
received message. A message whose last flit arrived at pcs_rx in the cycle of the loss or in the
six cycles before it can be discarded, and one that arrived earlier is delivered. Up to five
cycles before the loss it is always discarded, and six cycles before only when it starts in that
flit. Inbound requests whose message was incomplete free their slots, and responses to requests
of an earlier session are dropped and counted, so a response never outlives the session of its
request. The management agent drops the requests it holds without a response. An operation that
the register block has already accepted completes, so at most one management response of the old
session can still leave in the new one. The link leaves PARAM for UP only after this clean-up.

Quiet period after reset
========================

After reset the controller sends no flit until pcs_locked has been high for 2,048 cycles in
total. Only then does it send its first PARAM flit. A peer that was UP before the reset sees no
flit for longer than the loss limit of 1,024 cycles, so it declares a loss and enters PARAM with
a new epoch before the first PARAM flit arrives. This holds even when the reset side starts again
with the epoch it used before the reset.

===========================
Transaction layer
===========================

Outbound windows
================

The subordinate port decodes every AW and AR against 32 outbound windows. Window w has an
enable, a base and a mask for address bits [47:12] (a mask bit of 1 means the bit is compared),
a 10-bit destination node and a remote base for bits [47:12]. An address hits window w
when the following holds.

.. code-block:: text

    en[w] and ((addr[47:12] ^ base[w]) & mask[w]) == 0

The lowest-numbered hitting window is used. The remote address is formed as follows.

.. code-block:: text

    remote[47:12] = (rbase[w] & mask[w]) | (addr[47:12] & ~mask[w])
    remote[11:0]  = addr[11:0]

Software programs each window as a naturally aligned power-of-two region of at least 4 KB (the
mask holds ones from bit 47 down to the region size). An AXI burst never crosses 4 KB, so every
burst lies in one window. The hit is decided once per burst with AxADDR and held for all of its
pieces, while the destination and remote base of that window are read again for each piece.

Pieces
======

A burst is split into pieces. A piece is a maximal run of consecutive beats, in burst order,
whose addresses lie in one 256-byte-aligned block. An INCR burst is therefore split at every
256-byte boundary. A WRAP burst whose container exceeds 256 bytes is split at 256-byte boundaries
and at its wrap point, and a WRAP burst whose container is at most 256 bytes is one piece. INCR
and WRAP bursts of every legal size are supported, narrow transfers included. A FIXED burst of
one beat is handled as an INCR burst of one beat.

The byte range of a piece is the smallest contiguous range that covers every byte addressed by
its beats (for the first beat of an unaligned burst, the bytes from AxADDR to the next 2^AxSIZE
boundary). Each piece becomes one request message with addr = the remote address of the first
byte of its range and nbytes = the size of its range. A write piece is sent as WR when every byte
of its range has its strobe set, and otherwise as WRP with the strobes as its byte mask.

Read data returns in R beats produced from the response data, on each beat's byte lanes, in
burst order, with rlast on the last beat of the burst.

Local errors
============

The following requests are answered at the subordinate port without link traffic. Their
responses keep the per-ID order of section 5.4.

==========================================================  ==================================
Case                                                        Response
==========================================================  ==================================
No enabled window hits AxADDR                               DECERR for the whole burst
Read or plain write that is a FIXED burst of more than one  SLVERR for the whole burst
beat, has a reserved burst type, is a WRAP burst with
AxLEN other than 1, 3, 7 or 15 or with AxADDR not aligned
to 2^AxSIZE, or is an INCR burst that crosses a 4 KB
boundary
Atomic with an AWATOP value not in section 5.5, or AWLEN    SLVERR (B only for an AWATOP not
not zero                                                    listed)
Piece allocated a tag while the link is not UP with DATA    SLVERR for that piece
allowed (section 4.1), or while the device identifier
holds its reset value
==========================================================  ==================================

A burst that matches a DECERR case and a SLVERR case is answered with DECERR. The second row
does not apply to atomics, whose burst is checked by the third row only. An AtomicCompare of one
beat whose AWADDR is the midpoint of its container (AWBURST WRAP and AWLEN 0, as AXI5 gives it)
is therefore accepted. A burst answered as a whole is carried as one error piece, which takes
tags like any other piece.

The link state and the identifier are checked per piece at tag allocation, not per burst, so
one burst can have pieces with different statuses. A piece that passes this check stays valid.
If the link is lost before its message has been sent whole, the transmitter drops it and its tag
completes with SLVERR (section 4.10). A piece that reaches tag allocation while the
link is in RETRAIN of an established session is accepted and waits in the transmit queue until
the link returns to UP or is lost. A piece that reaches tag allocation in UP before the peer is
known to be UP completes with SLVERR, as in any other state without DATA allowed. Exclusive accesses (AxLOCK = 1) are performed as normal accesses and answered OKAY,
which tells the manager that the exclusive access failed. An error read returns all of its R
beats with the error status, and their data is not specified. A data-returning atomic returns an
error on its one R beat and on its B.

Tags, ordering and responses
============================

Every piece takes a tag, including pieces that fail locally. There are 256 read tags and 256 write
tags. A read piece holds a read tag and a write piece a write tag. AtomicStore holds a write tag,
and a data-returning atomic holds one read and one write tag and its message carries the read tag.
A request's tag field is the 8-bit index and gen is the 4-bit generation of the tag, which is
incremented at every completion. When tags or outbound write lines (64 lines of one piece each)
run out, the port stops accepting requests of that kind until they are freed.

Read pieces and write pieces (atomics included) enter the tracker on separate channels. A piece
is taken for tag allocation only when a tag of each kind it needs is free and not yet promised
to an earlier piece, so a piece that waits for a tag never holds a piece of the other kind. Plain
reads hold at most 252 read tags. The other four are kept for data-returning atomics, so an atomic
never waits for a read tag behind plain reads. A read tag that returns from quarantine counts as
one free read tag, also while every read tag is quarantined, so the limit holds after a timeout
or an abort.

A read tag is released when the last R beat of its piece enters the two-entry R output stage of
the port, before RREADY has taken it. A write tag is released when its piece's response passes
the B stage in order. For a piece that is not the last of its write this is at once, and for the
last piece it is when its B is loaded into the B register, ahead of the two-entry B output stage.
A released tag returns to its free list unless it is quarantined (section 5.8). A stalled R
channel therefore stops reads, and data-returning atomics once their read tags are used up
(section 5.5). A stalled B channel stops only writes.

Responses are returned in AXI order per ID. R beats of one ARID appear in AR acceptance order and
B responses of one AWID in AW acceptance order, even when one ID spans several peers and when
pieces fail locally. Responses of different IDs are independent. A write's B appears after the
response of its last piece, with the worst status of its pieces (DECERR over SLVERR over OKAY).
R and B are produced from separate queues, and a stalled R channel does not hold a B.

A response commits in the cycle its last quantum is received, if its tag is outstanding and its
gen and src_id match the tag's generation and destination. A response that does not match is
dropped and counted. The tracker takes one completion per cycle, and when several are due it
takes them in the following order: a response, a link-loss drop, a read-tag timeout or abort, a
write-tag timeout or abort, a local error. A response that commits therefore wins over a timeout
or abort of its tag in the same cycle, and the completions behind it wait.

Atomics
=======

The supported atomic operations are listed in the following table. An atomic is one beat of at
most 32 bytes and is never split. It uses the window of its AWADDR and follows the per-ID rules of
AXI5 (its ID is unique among outstanding transactions).

==============  ==========  ===============  ===============================================
Operation       AWATOP      Message          Response at the subordinate port
==============  ==========  ===============  ===============================================
AtomicStore     01eooo      ATM, write tag   B after WR_RSP
AtomicLoad      10eooo      ATM, read tag    One R beat (rlast) and B after ATM_RSP
AtomicSwap      110000      ATM, read tag    One R beat (rlast) and B after ATM_RSP
AtomicCompare   110001      ATM, read tag    One R beat (rlast) and B after ATM_RSP
==============  ==========  ===============  ===============================================

In the AWATOP column, e is the endianness bit and ooo the arithmetic operation, all of which are
carried to the target unchanged. The R beat carries the container bytes of the ATM_RSP on their
byte lanes. R and B carry the response status, and their order is free. At the target an atomic
needs both the read and the write permission of its window, and it is executed by the
network-on-chip with AWATOP as received. Atomics executed by the controller itself are later work.

If a read with the ID of a data-returning atomic is outstanding, which AXI5 does not allow, the
order of the atomic's R beat against that read's beats is not specified. While RREADY is held low,
the four read tags kept for data-returning atomics (section 5.4) and the two freed as their R beats
fill the R output stage let up to six data-returning atomics complete and return their B. The next
one waits for an R beat to be accepted, and the write pieces behind it wait with it.

Tag timeout
===========

A global tick occurs every TMO_TICK cycles. Each outstanding tag has a 2-bit age. The age is set
to zero when tx_pack places the first quantum of the tag's request message in a flit (the start
of the message), and every later tick advances it until it saturates at 3. A sweep inspects one
read tag and one write tag per cycle. When it reaches a saturated tag and no completion of higher
priority takes the cycle (section 5.4), the tag completes with SLVERR and a timeout is counted.
A data-returning atomic counts one timeout. Section 8.2 gives the resulting window. A replay of
the flit does not restart the age. A TMO_TICK of 0 disables the timeout. A tag that has an abort
deadline (section 5.7) no longer times out.

Until its message starts to leave, a tag cannot time out. It can then only be completed by the
link-loss drop, which also removes its queued message. The start precedes the first presentation
of the flit carrying that quantum on pcs_tx_flit by at least 4 cycles, and by more while
pcs_tx_ready is low or replays are sent.

Link-loss abort
===============

At a loss, requests that are queued or partly sent are dropped whole by the transmitter and their
tags complete with SLVERR, one per cycle. Every tag whose request message has started (section
5.6) no later than t_L + 1, where t_L is the cycle in which the link leaves UP or RETRAIN, and
that has no abort deadline yet, is given an abort deadline. The deadline lies ABORT_BOUND - 526 cycles
after t_L, or 2 cycles after it when ABORT_BOUND is below 528. The margin lets the abort sweep
reach every tag within ABORT_BOUND (section 8.3).

A response that commits before its tag's deadline completes the tag normally. From the deadline
on, a sweep that inspects one read tag and one write tag per cycle completes each such tag with
SLVERR, at the priority of a timeout (section 5.4). A response that commits before the sweep has
completed the tag still completes it normally, and a later one is dropped and counted as stale.
Each abort completion is counted (trk_evt_abort, one count per request, so a data-returning
atomic counts once). The responses keep the per-ID order at the port, and no message of a
completed tag is sent afterwards.

Deadlines are kept in two abort epochs, each with its own timer. A loss starts an idle epoch. A
tag keeps the first deadline it was given, so a later loss never extends it. When both epochs
are busy at a new loss, the tags that have no deadline join the epoch that was started last and
take its deadline, which is earlier than the new loss would give, and may already have passed.
An epoch is busy from its loss until every tag given its deadline has completed. A piece that
reaches tag allocation while the link is not UP completes with SLVERR without link traffic
(section 5.3). The latest cycle at which the last aborted response appears is given in section
8.3.

Quarantine
==========

A tag completed by a timeout or by an abort deadline stays off its free list for at least
QUARANTINE cycles after its completion. It returns to the free list no later than
2 x QUARANTINE + 16 cycles after its completion or after its release (section 5.4), whichever
is later. A response for it that arrives meanwhile does not match and is dropped and counted as
stale. A QUARANTINE of 0 disables the quarantine. The quarantine is set
longer than the fabric's message lifetime, so a late response can neither complete a reused tag
nor meet a wrapped generation.

Tags leave reset quarantined, with generation 0. A peer that has not yet declared the loss can
still answer a request sent before the reset, and that response could otherwise match a tag of
the new session with the same index and generation. No read or write tag is therefore handed out
until QUARANTINE cycles have passed since the release of reset. The reset value of 4,096 cycles
is chosen longer than the fabric's message lifetime, and software can lengthen the wait by
writing QUARANTINE before it ends, because the count is compared against the current value. A
QUARANTINE of 0 ends the wait at E2.

The wait is timed in the edges E1, E2, ... of the release of reset, where E2 is the first edge at
which registers leave their reset values. Let Q be the value of QUARANTINE in the cycle before an
edge. The quarantine ends at the first edge Em for which m - 2 is at least Q, and pieces are
taken for tag allocation from E(m + 1) on. With QUARANTINE unchanged since reset, m is
QUARANTINE + 2. A piece that waits at that time is offered to tx_pack in the cycle that begins
at E(m + 2), with tag 0 and generation 0 of its class. Until then pieces wait for a tag, as when
every tag is held, and this includes pieces that fail locally (section 5.3), which are answered
only after the wait. A response that arrives during the wait finds no outstanding tag. It is
dropped, counted on CNT_TRK_STALE (trk_evt_stale) and raises the STALE interrupt class, and its
credit is returned as for every response.

Inbound execution
=================

A request message from a peer is checked in the order of the following table. The first failing
check decides the response, and no check is silent.

=====  ===================================================================  ==========
Step   Check                                                                On failure
=====  ===================================================================  ==========
1      The device identifier is set and dst_id equals the node ID           DECERR
2      The message is well formed (section 3.10)                            SLVERR
3      An enabled inbound window contains addr                              DECERR
4      The firewall row of src_id grants the window (RD read, WR and WRP    SLVERR
       write, ATM read and write)
5      The access at the manager port succeeds                              BRESP or
                                                                            worst RRESP
=====  ===================================================================  ==========

The 32 inbound windows use the enable, base and mask rule of section 5.1 without translation.
The lowest-numbered hitting window is used. The firewall holds one 64-bit row per source node
(1,024 rows). Bit 2w of row r allows reads by source r in inbound window w, and bit 2w + 1
allows writes. Software reads and writes rows through the indirect firewall registers.

A software access (csr_exe_fw_req) takes the firewall memory ahead of every lookup in the first
cycle in which it is seen, and exe_csr_fw_done is asserted three cycles later, with
exe_csr_fw_rdata from a register. No other software access is granted before the cycle after
exe_csr_fw_done, and none is granted during the clear sweep after reset. exe_csr_fw_done is
asserted no more than four cycles after csr_exe_fw_req rises outside the sweep, whatever the
inbound traffic. A lookup that finds the memory taken waits in a lookup queue of 64 entries and
is performed later in arrival order, so the receive path never stalls. The gap between software
accesses, and the header memory cycle that every arrival and every issue needs, keep that queue
below 45 entries.

Every request whose header can be parsed is answered, except at a link loss (section 4.10). RD
is answered by RD_RSP, WR, WRP, AtomicStore and an ATM whose atop[5:4] is 00 by WR_RSP, and the
data-returning atomics by ATM_RSP. An ATM_RSP is sent when both the R beat and the B of the
atomic have arrived, and its status is the worse of RRESP and BRESP, with EXOKAY taken as OKAY.
An error response has len = 1 and no data. The response
carries dst_id = the request's src_id, src_id = the node ID, and the request's tag and gen.

Inbound ordering and responses
==============================

The controller holds 128 inbound request slots (the REQ credits) and 128 contexts. Up to 128
requests can be outstanding at the manager port. Writes (WR, WRP and ATM of every type) are
issued on AW in one arrival order across all sources, and reads on AR in arrival order. All
plain writes of one source use one AWID and all reads of one source one ARID (section 2.7). An
atomic waits until every earlier write with its source's AWID bucket has received its B, and
later writes of that bucket wait until the atomic's own B. Because AW issue follows one order, a
write that waits also holds every later write of the other sources.

A write response is sent only after the local B. Read data is staged in two line buffers and a
response is passed to the transmitter only when all of its data is staged, so a gap in R never
holds the link in the middle of a message. RREADY is low only while both lines are full.
Responses are sent in the order they become ready. Responses to requests that arrived in an
earlier link session are dropped and counted, including a response that is ready to leave in the
cycle of the loss.

A B whose BID, or an R burst whose RID, has no outstanding transaction is accepted and dropped.
exe_evt_stray is pulsed once for each such B and once for each such R burst, at its first beat.
When a stray B and a stray R burst are found in the same cycle, the two pulses are sent in
consecutive cycles. BREADY can be low for up to five consecutive cycles while a write's context
waits to be entered at the head of its AWID list, and it is otherwise high. RREADY is low only
while both line buffers are full.

===========================
Ordering and races
===========================

This section gives the outcome wherever requests meet on one address or resource, or states that
the order is free. Two definitions are used.

* A register write takes effect at the rising edge where psel, penable and pready are all high.
  A management operation takes effect in its commit cycle inside dsl_csr, in which no APB
  access completes. An APB write that completes before the commit cycle is ordered first, and
  one that completes later is ordered after, so the two never take effect in the same cycle. An
  APB access phase that falls in the commit cycle gets one wait state. A read there returns the
  value held before the management operation, because a read is sampled in the cycle before
  PREADY is high, and a write there is ordered after it. The cycle rules are given in the
  register map.
* A request uses the configuration it finds at its lookup. The outbound window hit is decided at
  the AW or AR handshake of the burst, and the window's destination and remote base are read for
  each piece as the burst is split. The identifier and link state are read at tag allocation. The
  inbound identifier, inbound window and firewall row are read at the inbound lookup, which
  follows the arrival of the request's last flit at pcs_rx.

The outcomes are listed in the following table.

=============================================  ===============================================
Case                                           Outcome
=============================================  ===============================================
Two sources write one address                  Order free at the target. Each piece is issued
                                               whole as one AXI burst, so every byte ends with
                                               the data of one of the two writes.
One source writes one address twice            Performed in the order of AW acceptance at the
                                               requester's subordinate port. Pieces leave in
                                               that order, the link and the switch keep it, and
                                               the target issues one source's writes in
                                               arrival order on one AWID.
One source reads one address twice             Performed in arrival order at the target, because
                                               all reads of one source use one ARID and R data
                                               is mapped back through a FIFO of contexts per
                                               ARID.
A read and a write of one source meet on one   Order free, unless the requester waits for the
address                                        write's B before it issues the read. The B is
                                               sent only after the target's local B.
Same-ID reads to several peers                 R data returns in AR acceptance order.
An atomic and a write of one source            Ordered by arrival at the target. The atomic waits
                                               for the earlier writes of its AWID bucket and
                                               holds the later ones.
Two atomics from two sources on one address    Order free. Each is one atomic operation of the
                                               network-on-chip.
APB access and management operation on one     Ordered by the cycle in which they take effect,
register                                       which is never the same cycle. An APB access
                                               phase in the commit cycle gets one wait state.
                                               A read there returns the value held before
                                               the management operation, and a write there
                                               is ordered after it.
Two conditional writes on one register         Ordered by arrival at dsl_csr. The first succeeds
                                               if the register holds its reset value. The second
                                               fails (FAILED) and returns the first's value.
Release (RESET) and claim (CWRITE) racing      Ordered by arrival at dsl_csr. A claim that
                                               arrives before the release fails.
Window reprogramming under traffic             A burst keeps the hit decided at its lookup. A
                                               write applies to every burst accepted 4 or more
                                               cycles after it took effect. Pieces of a burst
                                               that is still being split when the write takes
                                               effect can use the old and the new destination
                                               and remote base. Software must therefore change
                                               a window only while no burst that hits it is
                                               being split, and a window with several changed
                                               registers is changed by disabling it first.
Reads and writes waiting together at the        Independent. A read waiting for a read tag
subordinate port                               or RREADY never holds a write, and a write
                                               waiting for W data or a write tag never holds
                                               a read. Order holds within each direction, and
                                               between a read and a write it is free.
Firewall or inbound window reprogramming       A request uses the state at its inbound lookup.
under traffic                                  A change applies to every request whose last
                                               flit arrives 16 or more cycles after the change
                                               took effect (for the firewall, after the indirect
                                               write completed), and to no request whose access
                                               or error response was observed before the change
                                               began.
Identifier change under traffic                An outbound piece uses the identifier at its tag
                                               allocation (src_id, or SLVERR while it holds its
                                               reset value). An inbound request is checked
                                               against the identifier at its lookup. Responses
                                               to requests sent under the old ID still commit,
                                               because the requester matches tag, gen and the
                                               responder, not dst_id.
Software firewall access and inbound lookup    The software access is served first, and the
in the same cycle                              lookup waits in the lookup queue.
Response commit and timeout or abort of the    The response commits.
same tag in the same cycle
Requests and responses competing for the       Management first, then responses, then requests,
transmitter                                    at each message boundary. A response waits at
                                               most for the end of the message being packed.
                                               Requests can wait while the node serves a
                                               saturating stream of inbound reads.
=============================================  ===============================================

The switch must deliver the messages of one VC from one source to one destination in the order
they were sent. The PCS-and-switch model does so.

===========================
Manager-port properties
===========================

The network-on-chip behind the manager port must provide the two AXI5 interface properties in
the following table.

==============================  ==============================================================
Property                        Reason
==============================  ==============================================================
Ordered_Write_Observation       All writes of one source share one AWID and are issued in
                                arrival order. Same-ID ordering alone orders only the B
                                responses, so a flag written after data to another address
                                could be observed first. This property makes writes of one ID
                                observable in issue order.
Read_Interleaving_Disabled      A read response is staged whole in two line buffers before it
                                is sent. Interleaved R beats of several IDs could fill both
                                buffers with incomplete bursts, and no burst could complete.
==============================  ==============================================================

A bound checker asserts that RID does not change within a burst at the manager port.

===========================
Budgets
===========================

Replay loop
===========

The replay window of 256 flits covers a whole loop of 256 x 2.083 ns = 533.3 ns. The loop runs
from a flit's select into the replay window to the processing of its ack, both controllers'
pipelines included. The controller share of the loop is itemized in the following table. The
peer's share is counted with the same stages, and the switch port must not exceed it.

=================================================================  =======
Step                                                               Cycles
=================================================================  =======
tx_rply: new flit selected to flit at the PCS                      4
Peer rx_chk: flit at the PCS to in-order acceptance                4
Peer tx_rply: ack written into the next flit header to the PCS     3
rx_chk: returning flit at the PCS to verified header               4
rx_unpk ack extraction and tx_rply ack apply                       2
Total controller share                                             17
=================================================================  =======

The channel allowance is 256 - 17 = 239 cycles (497.9 ns). It is the round trip from pcs_tx of
one end to pcs_rx of the other and back, PCS and FEC included, within which a full-rate stream
never waits for the window.

Tag timeout precision
=====================

Let s be the cycle in which a tag's request message starts (section 5.6) and T = TMO_TICK. The
tag times out in a cycle t within the following window.

.. code-block:: text

    s + 2T + 2  <=  t  <=  s + 3T + 256 + H

The third tick after the start falls between s + 2T + 1 and s + 3T, and the sweep reaches the
tag within 256 cycles after its age saturates. H is the number of cycles in which a completion of
higher priority (section 5.4) was taken meanwhile, which is 0 on an otherwise idle tracker. A
response whose last flit arrives at pcs_rx up to 2 x TMO_TICK - 16 cycles after the start always
commits. The SLVERR of a timed-out tag then appears at the port in per-ID order, no later than
16 + 2 x N cycles after t, where N is the number of R beats (for a read tag) or B responses (for a
write tag) that the port owes ahead of it, with RREADY and BREADY held high.

Abort completion
================

Let t_L be the cycle in which the link leaves UP or RETRAIN at a loss that starts an abort
epoch, and let B = max(ABORT_BOUND, 528). With RREADY and BREADY held high from t_L, the last
SLVERR response of the tags that take this epoch's deadline appears at the subordinate port no
later than the following cycles.

.. code-block:: text

    R:  t_L + B + 16 + H + 2 x N_R
    B:  t_L + B + 16 + H + N_B

N_R is the number of R beats still owed at t_L for bursts accepted before t_L, and N_B is the
number of write tags held at t_L plus the number of B responses still owed at t_L. H is the
number of cycles after the deadline in which a response or a drop took the completion slot,
which is 0 while the link stays down. Tags that join the epoch at a later loss take the epoch's
deadline, so the same bound counts from the t_L of the loss that started the epoch. Later losses,
however many, do not move this bound, because they never extend a deadline. If a burst accepted
before t_L still has pieces without a tag at t_L, and every tag of their kind is held or in
quarantine, those pieces wait for a tag, and the bound grows by 2 x QUARANTINE + 16.

Round trips for the throughput targets
======================================

The round trips at which the throughput targets are measured are given in the following table.
A round trip is counted from the cycle the flit carrying a request's first quantum is taken at
pcs_tx to the cycle the flit carrying the end of its response arrives at pcs_rx.

===========================  ==========  ==================================================
Target                       Cycles      Setting
===========================  ==========  ==================================================
Streaming 256-byte writes    512         Twice the design link round trip of 256 cycles,
                                         one for each hop
256-byte reads               576         The peer round trip of 1.2 us
===========================  ==========  ==================================================

From tag allocation to the matching of its response, a write then takes about 530 cycles, under
the 580 cycles (256 tags x 2.27 cycles per write) at which 256 write tags sustain the full flit
rate.

Idle latency
============

The idle latency paths are given in the following table, measured on an idle link with tags,
credits and pcs_tx_ready available. Each limit is 14 cycles.

============================================  ==================================  ======
Path                                          Stages                              Cycles
============================================  ==================================  ======
AR handshake to the first flit on pcs_tx      ob_axi 3, ob_trk 3, tx_pack 3,      13
                                              tx_rply 4
Last flit of a request on pcs_rx to           rx_chk 4, rx_unpk 3, ib_exe 5       12
m_axi_arvalid
============================================  ==================================  ======

A latency of n cycles means that the output is valid in the cycle that begins n rising edges
after the input's handshake or arrival edge.

===========================
Reset
===========================

The controller has one reset, rst_n, for its whole clock domain. Asserting it abandons every
transaction in progress at every port. The ports behave as in the following table while reset
is asserted.

==================  ============================================================================
Port group          In reset
==================  ============================================================================
PCS transmit        pcs_tx_valid low
PCS receive         Flits ignored
PCS control         pcs_enable low, pcs_retrain low
AXI5 subordinate    awready, wready and arready low, bvalid and rvalid low
AXI5 manager        awvalid, wvalid and arvalid low, bready and rready low
APB4                pready low, prdata zero, pslverr low
Interrupt           irq low
==================  ============================================================================

No port accepts a transfer while the logic behind it is in reset. AXI requires both sides of an
interface to leave reset together. The integration therefore resets the network-on-chip interfaces
of both AXI ports with the controller, or keeps them idle across its reset. After reset the
manager port holds bready and rready high while it has nothing outstanding, and drops a B or R
whose ID has no outstanding transaction and counts it on CNT_STRAY.

Effect on the peer
==================

A reset stops all flits. The peer sees no CRC-good flit and declares a loss after 1,024 cycles.
The reset side then keeps the quiet period of section 4.11, so its first PARAM flit meets a peer
that has already left UP. Every outstanding tag at the peer's requesters that targets this node
completes by abort or timeout, because no response to them will come.

Firewall after reset
====================

After reset the hardware writes zero to all 1,024 firewall rows. The link does not go UP until
this sweep has finished. No source has access to any inbound window until software grants it.
A software firewall access made during the sweep completes after the sweep. The sweep takes
fewer cycles than the quiet period and does not delay the first bring-up.

First cycle after reset
=======================

An access in the first cycle after reset is handled as follows.

* APB: PREADY is low in that cycle, so an access phase that falls in it gets one wait state. The
  access then completes normally and sees the reset values.
* AXI5 subordinate: AWREADY, WREADY and ARREADY are low in that cycle. A request presented in it
  is accepted one cycle later and answered with DECERR, because every outbound window is
  disabled at reset (section 5.3). Once software has enabled a window, a request that hits it
  before the link is UP gets SLVERR. Both answers come after the reset quarantine of the tags
  (section 5.8).
* AXI5 manager: nothing is issued until the link has been UP and a peer has sent a request.
* PCS: pcs_enable rises because LINK_CTRL.EN resets to 1, and no flit is sent before the end
  of the quiet period. A node therefore brings its link up without local software, and a
  fabric manager can discover it.

===========================
Management
===========================

Packets and routes
==================

Management packets use the MGT VC and run alongside data traffic. A fabric manager reaches a
controller either by path, before the controller has an identity, or by node ID. A path-addressed
request arrives with its forward path consumed by the switches and its return path in the route
field. Every response is sent to dst_id = the request's src_id and carries the request's path,
op, tid, manager and paddr. A path-addressed response (path = 1) copies the request's route
length and route, and an ID-addressed response (path = 0) has both zero. The src_id of a response
is the node ID held after the operation, so the response to a write of DEV_ID carries the new
ID. The agent does not check the dst_id of a request.

Operations and statuses
=======================

The management agent executes one register operation at a time, in arrival order, and answers
every MGT_REQ with exactly one MGT_RSP. The exception is a link loss, at which the requests the
agent holds are dropped without a response (section 4.10), and the manager retries them. The
response's value is the register value held after the operation. An MGT_RSP or MGT_NTF received
by the controller is dropped and counted on CNT_MGT_BAD. An MGT_NTF_ACK gets no response and
acts only on the notifications (section 10.5). The operations are listed in the following
table.

=======  ==================================================================================
Op       Effect
=======  ==================================================================================
READ     Returns the register value
WRITE    Plain write of the register, as an APB write with all strobes set
CWRITE   Writes the register only if its full 32-bit value is the reset value, else fails
RESET    Returns the register to its reset value
=======  ==================================================================================

The statuses are listed in the following table.

=========  =====  ============================================================================
Status     Code   Meaning
=========  =====  ============================================================================
OK         0      The operation was performed
FAILED     1      A CWRITE found the register not at its reset value, the register was busy,
                  or op is not listed
DENIED     2      A plain WRITE of a claim register, or a RESET of a claim register by a
                  manager other than its holder
BADADDR    3      No register at paddr, or a change of a read-only register. The value is zero
                  for an unmapped address.
=========  =====  ============================================================================

The outcome of every operation on every register type is given in the register map. A request
whose response is lost can be retried, and the retry returns the value held after it.

Parameter space
===============

The parameter space is the register space. The parameter address is the register byte address,
and the registers and their reset values are those of the register map. The management-visible
registers include the following:

* the device descriptor (class, vendor, version, port count of 1), read only,
* the device identifier, whose low 10 bits are the node ID (reset value 0xFFFF_FFFF, unset),
* the port owner, a manager ID with reset value 0 (free),
* the notification table of four entries (registrant, route, resend interval, ack timeout),
* the link event status (attach and detach counts and the current link state).

Data traffic is accepted only when the identifier differs from its reset value and the link is
UP. APB writes are plain writes to every writable register.

Claim and release
=================

A manager claims the port by a CWRITE of the port owner with its own manager ID. The claim
succeeds only against the reset value, so a second manager's claim fails and reads back the
first owner's ID. The owner releases the port by a RESET of the port owner. A RESET succeeds only
when the requesting manager equals the current owner, so a retried release whose first response
was lost cannot erase a claim made by another manager in between. A manager registers in a free
notification entry by a CWRITE of the entry's registrant with its own manager ID, and only the
registrant can release it by RESET. Manager IDs are nonzero. A manager assigns the device
identifier by CWRITE, which succeeds only while the identifier is unset. The identifier is an
ordinary register otherwise. Ownership is advisory, and every register other than the claim
registers accepts WRITE and RESET from any manager.

Conditional writes are executed by dsl_csr as one compare-and-write, in arrival order. Two
conditional writes back to back and an APB write racing them are ordered as in section 6.

Notifications
=============

The agent reports every attach and detach event to each registered entry of the notification
table in an MGT_NTF. An entry is registered while its NTF_REG holds a nonzero manager ID.
Notifications leave through the same output register towards tx_pack as responses, on the MGT
VC.

An attach starts a round. Let t_a be the cycle in which lnk_attach is high, which is the first
cycle of UP after PARAM. At the end of t_a every entry registered in t_a is given an attach
notification and, if a detach has occurred since the previous attach, a detach notification
ahead of it. An entry registered later in the round waits for the next attach. A notification
is resent until an MGT_NTF_ACK with its tid and manager arrives, until the entry's ack timeout
expires, or until the round ends.

The fields of an MGT_NTF are given in the following table. Fields not listed are zero.

===================  ========================================================================
Field                Value
===================  ========================================================================
opcode, len          MGT_NTF (0x32), 5
path                 1 when NTF_ROUTE0.LEN is nonzero, otherwise 0
dst_id               NTF_ROUTE0.NODE when path is 0, otherwise zero
src_id               The node ID (DEV_ID[9:0]) when the notification is loaded
tid                  Value bits [15:0]
manager              The entry's NTF_REG when the notification is loaded
paddr                0x0010, the address of EVT_STATUS
route length, route  NTF_ROUTE0 to NTF_ROUTE3 as stored when path is 1, otherwise zero
value                Bits [7:0] and [15:8] are the attach and detach counts of EVT_STATUS just
                     after the reported event. Bit 16 is 1 for an attach and 0 for a detach.
===================  ========================================================================

In round A (the A-th attach since reset) after D detaches, the detach notification therefore
carries the counts A - 1 and D, and the attach notification A and D, both modulo 256. The tid
changes with every event and repeats only after 256 attaches and 256 detaches. Several
detaches before one attach are reported by one detach notification, whose detach count shows
how many occurred, so a manager sees from the counts which events it missed.

Order and timing
----------------

An entry has at most two notifications in a round, detach and attach. Due notifications are
loaded into the output register in entry order, entry 0 first, and within an entry the detach
notification ahead of the attach notification. The first notification of a round is loaded in
cycle t_a + 1 at the earliest and offered to tx_pack from cycle t_a + 2. tx_pack takes it once
DATA flits are allowed.

Time in a round is counted in units of 1,024 cycles from the attach, and the INTERVAL and
TIMEOUT fields of NTF_TIMING are in these units. Entry n is examined in cycle
t_a + 1 + 1024 x u + n for u = 1, 2 and so on, and in that cycle the following applies.

* If u >= max(TIMEOUT, 1) and a notification of the entry is not yet acknowledged, the entry
  times out. Its notifications stop, and mgt_evt_ntf_tmo is high in cycle
  t_a + 2 + 1024 x max(TIMEOUT, 1) + n, once per entry and round. This counts CNT_NTF_TMO and
  sets IRQ_STATUS.NTF_TMO. An entry whose notifications were all acknowledged does not time
  out.
* Otherwise, if INTERVAL is nonzero and u is the entry's next resend unit, each notification of
  the entry that is not acknowledged becomes due again. The first resend unit is INTERVAL and
  each later one is INTERVAL units after the previous one. A due notification is loaded no
  earlier than the following cycle.

The timeout cycle is exact. A resend is offered to tx_pack no earlier than two cycles after its
examination cycle, and later only by the notifications ahead of it in entry order, the
responses it alternates with, and tx_pack backpressure. INTERVAL = 0 disables resends, and
TIMEOUT = 0 acts as 1. NTF_ROUTE0 to NTF_ROUTE3 and NTF_TIMING are read when used, so a change
during a round applies from the next load or examination. A change of NTF_REG is covered under
acknowledgement and deregistration below. Each notification taken by tx_pack counts once, on
CNT_NTF_SENT for its first send and on CNT_NTF_RESENT for each resend.

Acknowledgement and deregistration
----------------------------------

An MGT_NTF_ACK stops every notification in progress whose tid equals the ack's tid and whose
entry's NTF_REG equals the ack's manager, from the cycle after the ack reaches the agent. A
resend already in the output register at that time is still sent. An ack that matches nothing
has no effect and is not counted. An ack frees its receive slot like any packet that gets no
response.

An entry whose NTF_REG changes during a round drops the rest of its round. The change can be to
zero (a RESET by the registrant or an APB write) or to another nonzero manager (an APB write,
because a management WRITE of NTF_REG is DENIED). Let t_c be the first cycle in which NTF_REG
reads the new value, which for an APB write is the cycle after its last access cycle. From t_c
on, the following applies to the entry until the next attach.

* No notification is loaded for it. Its notifications that are due, including a resend due for
  loading in t_c, are dropped, and so are its later resends.
* Its ack wait ends. An ack from the old manager matches nothing.
* It does not time out if t_c is no later than its timeout examination cycle
  t_a + 1 + 1024 x max(TIMEOUT, 1) + n.
* A new nonzero manager gets nothing in the round, neither a resend nor a notification of the
  round that was not yet sent. It is notified from the next attach on, whose round also reports
  the detach that precedes it.

A notification of the entry that was loaded into the output register before t_c is still sent,
with the old manager. A write that leaves NTF_REG at the value it holds changes nothing. A
manager that registers in a free entry during a round also waits for the next attach.

Link loss
---------

A detach ends the round. Notifications that are not acknowledged are abandoned without a
timeout, nothing is sent while the link is down, and the detach is held for the next round. A
notification in the output register at the loss is dropped, and notifications taken by tx_pack
but not yet sent are flushed with the other queued messages (section 4.10). A RETRAIN that
resumes UP is not an event and does not disturb a round.

Sharing the MGT VC
------------------

Responses and notifications share the output register and the peer's four MGT credits. When a
response and a notification are both ready to be loaded, they take turns, so neither waits
behind more than one message of the other kind. At most eight notifications are due at a time,
and each is loaded at most once per unit of 1,024 cycles, so notifications never hold the VC
for long. Notifications use no receive credit, and the agent still sends exactly one response
per request.

Manager obligations
===================

A manager must sink management responses and notifications unconditionally. With the agent's
rule of one response per request and its four MGT credits, this keeps the single management VC
free of deadlock. A manager must use a nonzero manager ID and claim with its own ID.

===========================
Register map
===========================

The register map follows, and its registers are seen at the APB4 port and, at the same byte
addresses, in the management parameter space.

.. include:: registers.rst

