Register block
==============

dsl_csr holds every software-visible register of the controller. It has two
ports onto one register space: the APB4 subordinate port for local software and
the management port, through which dsl_mgt executes the operations of
management packets. A management parameter address is the register byte
address, so managers reach every register. Addresses are 16-bit byte addresses
of 32-bit registers. An address with bits [1:0] not zero, and every address not
listed in the register table, is unmapped. Unused bits read as zero and ignore writes.

The access types used in the tables are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Behaviour
   * - RO
     - Read only. A write is an error and changes nothing.
   * - RW
     - Read and write.
   * - RWC
     - Claim register. APB reads and writes it as RW. Management access follows
       the claim rules of the management port.
   * - RC
     - Read only counter. A write of any value clears the bytes selected by
       PSTRB. An event in the clearing cycle is counted after the clear.
   * - W1C
     - Status. A written 1 in a byte selected by PSTRB clears the bit. An event
       in the same cycle sets the bit again.
   * - RWF
     - Read and write, refused while a firewall access is in progress
       (FW_STATUS.BUSY = 1).
   * - CMD
     - Command. A write starts an action. Refused while FW_STATUS.BUSY = 1.

APB port
--------

An APB read is sampled in the cycle before the cycle in which PREADY is high,
which for a zero-wait access is the setup phase. An APB write takes effect at
the end of its last access cycle, and bytes whose PSTRB bit is clear keep their
value. PREADY is high in the access phase, so accesses complete with zero wait
states. The exception is the commit cycle of a management operation (see
Ordering below), in which PREADY is low, so an access phase that falls in that
cycle gets one wait state. PREADY is low while the block is in reset and in the first
cycle after reset. An access phase that falls in that first cycle completes one
cycle later, and an access whose setup phase lies in it completes normally.
PPROT is not checked.

PSLVERR is raised for the cases listed below. The access then changes nothing
and a read returns zero.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Access
     - PSLVERR
   * - Read or write of an unmapped address
     - 1
   * - Write to an RO register
     - 1
   * - Write to an RWF or CMD register while FW_STATUS.BUSY = 1
     - 1
   * - Read of an RWF or CMD register while FW_STATUS.BUSY = 1
     - 0
   * - Any other access
     - 0

Management port
---------------

dsl_mgt presents one operation at a time on mgt_csr_req_* (op, addr, wdata and
the requesting manager id mgr). Each accepted operation gets exactly one
response on csr_mgt_rsp_*, in acceptance order, with a status and rdata. rdata
is the register value held after the operation, read in the cycle after the
commit cycle, and zero for an unmapped address. The outcome of each operation
is given in the following table, where the first matching column decides.

.. list-table::
   :header-rows: 1
   :widths: 14 18 22 22 24

   * - Operation
     - Unmapped, or RO
     - RWC register
     - RWF or CMD while busy
     - Otherwise
   * - READ (0)
     - BADADDR if unmapped, OK if RO
     - OK
     - OK
     - OK
   * - WRITE (1)
     - BADADDR
     - DENIED, no change
     - FAILED, no change
     - OK, written
   * - CWRITE (2)
     - BADADDR
     - as Otherwise
     - FAILED, no change
     - OK and written if the register holds its reset value, else FAILED
   * - RESET (3)
     - BADADDR
     - OK and reset if mgr equals the register value, else DENIED
     - FAILED, no change
     - OK, reset
   * - 4 to 7
     - FAILED
     - FAILED
     - FAILED
     - FAILED

Status values are OK 0, FAILED 1, DENIED 2 and BADADDR 3. A management write
uses all four byte lanes and has the effect of an APB write of the same value,
so it clears a counter (RC), clears the written bits of a W1C register and
starts a command (CMD). A reset writes the register's reset value, which for RC
and W1C registers means clearing every bit and for FW_CMD writes zero, which
starts nothing. The compare of a CWRITE is against the full 32-bit value read,
reserved bits included.

The claim registers are PORT_OWNER and the registrant word of each notification
entry (NTF_REG). A manager claims one with CWRITE, normally writing its own
manager id, and the claim succeeds only while the register holds zero. A second
manager's claim fails and its response carries the first owner's id. RESET
succeeds only for the manager whose id the register holds, so a retried release
cannot erase a later claim. A plain WRITE of a claim register is DENIED.

Ordering
--------

A management operation is executed in four steps. The request is accepted in a
cycle with mgt_csr_req_valid and mgt_csr_req_ready high. The register is read in
the next cycle, the read cycle. The read cycle is repeated while an APB write
completes in it, or while exe_csr_fw_done is high in it. The following cycle is
the commit cycle, in which the register is written. The value read is compared
at the end of the read cycle and the outcome is registered, which gives the same
result as a compare in the commit cycle, because nothing writes the register in
between. The cycle after that reads the result, and csr_mgt_rsp_valid is high for
one cycle, two cycles after the commit cycle. mgt_csr_req_ready is high again in
that response cycle, so an operation takes at least four cycles.

Operations of both ports are therefore ordered by the cycle in which they take
effect. An APB write that completes before the commit cycle is ordered first,
and the management operation compares against its result. An APB access never
completes in the commit cycle, and a write that completes later is ordered after
the management operation. A read sampled in the commit cycle or earlier returns
the value held before the management operation, even when it completes later.
Two management operations are ordered by acceptance, so of two back-to-back
CWRITEs of a claim register the second fails and reads back the first one's
value.

Counters, interrupt status and the event fields change without a write. For
these, a management compare uses the value of the read cycle, which can be one
event behind.

Register table
==============

The registers are listed in the following table. n is the notification entry
(0 to 3) and w the window (0 to 31).

.. list-table::
   :header-rows: 1
   :widths: 18 18 8 14 42

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - DEV_VENDOR
     - RO
     - 0x0003_0D51
     - Vendor id and device class
   * - 0x0004
     - DEV_VERSION
     - RO
     - 0x0001_0100
     - Version and port count
   * - 0x0008
     - DEV_ID
     - RW
     - 0xFFFF_FFFF
     - Device identifier, bits [9:0] are the node id
   * - 0x000C
     - PORT_OWNER
     - RWC
     - 0x0000_0000
     - Manager id of the port owner, zero when unclaimed
   * - 0x0010
     - EVT_STATUS
     - RO
     - 0x0000_0000
     - Attach and detach event counts and link state
   * - 0x0014
     - LINK_CTRL
     - RW
     - 0x0000_0001
     - Link enable
   * - 0x0018
     - LINK_STATUS
     - RO
     - 0x0000_0000
     - Link state
   * - 0x0100 + 0x20·n
     - NTF_REG(n)
     - RWC
     - 0x0000_0000
     - Manager id of the registrant of notification entry n
   * - 0x0104 + 0x20·n
     - NTF_ROUTE0(n)
     - RW
     - 0x0000_0000
     - Route length and route bytes 0 to 2
   * - 0x0108 + 0x20·n
     - NTF_ROUTE1(n)
     - RW
     - 0x0000_0000
     - Route bytes 3 to 6
   * - 0x010C + 0x20·n
     - NTF_ROUTE2(n)
     - RW
     - 0x0000_0000
     - Route bytes 7 to 10
   * - 0x0110 + 0x20·n
     - NTF_ROUTE3(n)
     - RW
     - 0x0000_0000
     - Route bytes 11 to 14
   * - 0x0114 + 0x20·n
     - NTF_TIMING(n)
     - RW
     - 0x0400_0040
     - Resend interval and acknowledgement timeout
   * - 0x0200
     - TMO_TICK
     - RW
     - 0x0000_4000
     - Clock cycles per tag age tick
   * - 0x0204
     - ABORT_BOUND
     - RW
     - 0x0001_0000
     - Clock cycles from link loss to the abort of outstanding tags
   * - 0x0208
     - QUARANTINE
     - RW
     - 0x0000_1000
     - Clock cycles a timed-out or aborted tag stays off the free list, and after reset before
       the first tag is handed out
   * - 0x020C
     - REPLAY_TMO
     - RW
     - 0x0000_0400
     - Clock cycles without ack progress before a replay
   * - 0x0210
     - RETRAIN_LIMIT
     - RW
     - 0x0000_0008
     - Consecutive replays without ack progress that request a retrain
   * - 0x0214
     - RETRAIN_TMO
     - RW
     - 0x0007_5300
     - Clock cycles a retrain may take before loss is declared
   * - 0x0218
     - ACK_COAL
     - RW
     - 0x0000_4020
     - Ack coalescing count and timer
   * - 0x021C
     - PARAM_INTERVAL
     - RW
     - 0x0000_0100
     - Clock cycles between repeated PARAM and RESUME flits (below 3 acts as 3)
   * - 0x0300
     - IRQ_STATUS
     - W1C
     - 0x0000_0000
     - Interrupt status
   * - 0x0304
     - IRQ_ENABLE
     - RW
     - 0x0000_0000
     - Interrupt enable
   * - 0x0380
     - FW_ROW
     - RWF
     - 0x0000_0000
     - Firewall row (source node id) of the next access
   * - 0x0384
     - FW_DATA_LO
     - RWF
     - 0x0000_0000
     - Firewall row bits [31:0]
   * - 0x0388
     - FW_DATA_HI
     - RWF
     - 0x0000_0000
     - Firewall row bits [63:32]
   * - 0x038C
     - FW_CMD
     - CMD
     - 0x0000_0000
     - Firewall command
   * - 0x0390
     - FW_STATUS
     - RO
     - 0x0000_0000
     - Firewall access status
   * - 0x0400 + 4·i
     - CNT_*
     - RC
     - 0x0000_0000
     - Event counter i, listed under event counters
   * - 0x0800 + 0x20·w
     - OBW_CTRL(w)
     - RW
     - 0x0000_0C00
     - Outbound window enable, size and destination
   * - 0x0804 + 0x20·w
     - OBW_LBASE_LO(w)
     - RW
     - 0x0000_0000
     - Local base, address bits [31:12]
   * - 0x0808 + 0x20·w
     - OBW_LBASE_HI(w)
     - RW
     - 0x0000_0000
     - Local base, address bits [47:32]
   * - 0x080C + 0x20·w
     - OBW_RBASE_LO(w)
     - RW
     - 0x0000_0000
     - Remote base, address bits [31:12]
   * - 0x0810 + 0x20·w
     - OBW_RBASE_HI(w)
     - RW
     - 0x0000_0000
     - Remote base, address bits [47:32]
   * - 0x0C00 + 0x10·w
     - IBW_CTRL(w)
     - RW
     - 0x0000_0C00
     - Inbound window enable and size
   * - 0x0C04 + 0x10·w
     - IBW_BASE_LO(w)
     - RW
     - 0x0000_0000
     - Base, address bits [31:12]
   * - 0x0C08 + 0x10·w
     - IBW_BASE_HI(w)
     - RW
     - 0x0000_0000
     - Base, address bits [47:32]

Device, link and notification fields
====================================

The fields of the device, link and notification registers are given below.

.. list-table::
   :header-rows: 1
   :widths: 20 12 18 50

   * - Register
     - Bits
     - Field
     - Description
   * - DEV_VENDOR
     - [15:0]
     - VENDOR_ID
     - 0x0D51
   * - DEV_VENDOR
     - [31:16]
     - CLASS
     - 0x0003, scale-up link port
   * - DEV_VERSION
     - [15:0]
     - VERSION
     - 0x0100, version 1.0
   * - DEV_VERSION
     - [23:16]
     - PORTS
     - 1
   * - DEV_ID
     - [31:0]
     - ID
     - Identifier. Bits [9:0] drive cfg_node_id. cfg_id_set is 1 while the
       identifier differs from 0xFFFF_FFFF.
   * - PORT_OWNER
     - [31:0]
     - OWNER
     - Manager id of the port owner, zero while the port is unclaimed
   * - EVT_STATUS
     - [7:0]
     - ATTACH
     - Attach events since reset, modulo 256
   * - EVT_STATUS
     - [15:8]
     - DETACH
     - Detach events since reset, modulo 256
   * - EVT_STATUS
     - [18:16]
     - STATE
     - Link state (lnk_state)
   * - LINK_CTRL
     - [0]
     - EN
     - Link enable, drives cfg_link_en. It is set at reset, so a node without local
       software brings its link up and can be discovered by a fabric manager
   * - LINK_STATUS
     - [2:0]
     - STATE
     - Link state: 0 DISABLED, 1 WAIT_PCS, 2 PARAM, 3 UP, 4 RETRAIN
   * - NTF_REG
     - [31:0]
     - MANAGER
     - Manager id of the registrant, zero while the entry is free
   * - NTF_ROUTE0
     - [7:0]
     - LEN
     - Route length in bytes, at most 15. A notification is path addressed when LEN is
       nonzero and ID addressed when it is zero.
   * - NTF_ROUTE0
     - [17:8]
     - NODE
     - Destination node id of an ID-addressed notification, used only while LEN is zero
       (these bits are route bytes 0 and 1 otherwise)
   * - NTF_ROUTE0..3
     - 8 bits each
     - route bytes
     - Byte k of the 16 bytes (k = 0 is LEN, k = 1 to 15 are route bytes 0 to
       14) is bits [8(k mod 4)+7 : 8(k mod 4)] of NTF_ROUTE(k / 4), the byte
       order of quanta 2 and 3 of a management message.
   * - NTF_TIMING
     - [15:0]
     - INTERVAL
     - Resend interval, in units of 1024 clock cycles (reset 64). Zero disables
       resends.
   * - NTF_TIMING
     - [31:16]
     - TIMEOUT
     - Acknowledgement timeout from the attach, in units of 1024 clock cycles
       (reset 1024). Zero acts as 1.

The notification sender reads the entries as given in section 10.5. Their
registers are read and written like any other. A change of NTF_REG during a
round, to zero or to another manager, drops the entry's notifications of that
round from the first cycle in which the new value is read, without a timeout,
and a new manager is notified from the next attach on (section 10.5).

Timing fields
=============

The timing registers drive the configuration outputs listed below. Each field
sits at bit 0 of its register, except in ACK_COAL.

.. list-table::
   :header-rows: 1
   :widths: 22 12 28 38

   * - Register
     - Bits
     - Output
     - Reset
   * - TMO_TICK
     - [23:0]
     - cfg_tmo_tick
     - 16384
   * - ABORT_BOUND
     - [23:0]
     - cfg_abort_bound
     - 65536
   * - QUARANTINE
     - [15:0]
     - cfg_quarantine
     - 4096
   * - REPLAY_TMO
     - [15:0]
     - cfg_replay_tmo
     - 1024
   * - RETRAIN_LIMIT
     - [3:0]
     - cfg_retrain_limit
     - 8
   * - RETRAIN_TMO
     - [23:0]
     - cfg_retrain_tmo
     - 480000
   * - ACK_COAL
     - [7:0]
     - cfg_ack_count
     - 32
   * - ACK_COAL
     - [15:8]
     - cfg_ack_timer
     - 64
   * - PARAM_INTERVAL
     - [11:0]
     - cfg_param_interval
     - 256

Every configuration output, cfg_node_id and cfg_id_set included, changes at
the end of the cycle in which the write takes effect.

Windows
=======

Each outbound window w is described by OBW_CTRL(w) and its two bases, and each
inbound window by IBW_CTRL(w) and its base. The control fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 60

   * - Register
     - Bits
     - Field
     - Description
   * - OBW_CTRL, IBW_CTRL
     - [0]
     - EN
     - Window enable, drives cfg_obw_en[w] or cfg_ibw_en[w]
   * - OBW_CTRL, IBW_CTRL
     - [13:8]
     - SIZE
     - log2 of the window size in bytes, 12 to 47 (reset 12, 4 KB), reads back
       limited to that range
   * - OBW_CTRL
     - [25:16]
     - DST
     - Destination node id, drives cfg_obw_dst[w]
   * - \*BASE_LO
     - [31:12]
     - ADDR_LO
     - Address bits [31:12] of the base, in place
   * - \*BASE_HI
     - [15:0]
     - ADDR_HI
     - Address bits [47:32] of the base

The bases drive cfg_obw_base, cfg_obw_rbase and cfg_ibw_base as address bits
[47:12]. A write of SIZE is converted into the compare mask, which is held in
flops. With S the written value limited to the range 12 to 47 (a smaller value
acts as 12, a larger one as 47), mask bit b, which covers address bit 12 + b,
is 1 when 12 + b >= S. Only the mask is stored, so SIZE reads back as S, the
size in effect. Bases are stored as written. Software must align every base to the window size,
because the base bits below S are not compared and not translated.

Firewall, counters and interrupts
=================================

Firewall access
---------------

The firewall SRAM in dsl_ib_exe holds one 64-bit row per source node. Bit 2w of
a row allows reads through inbound window w and bit 2w+1 allows writes. Software
reaches a row through FW_ROW, FW_DATA_LO, FW_DATA_HI and FW_CMD, with the fields
listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 62

   * - Register
     - Bits
     - Field
     - Description
   * - FW_ROW
     - [9:0]
     - ROW
     - Row, the source node id
   * - FW_DATA_LO, FW_DATA_HI
     - [31:0]
     - DATA
     - Row bits [31:0] in FW_DATA_LO and bits [63:32] in FW_DATA_HI
   * - FW_CMD
     - [0]
     - START
     - Write 1 to start an access of row FW_ROW. Reads as 0.
   * - FW_CMD
     - [1]
     - WRITE
     - 1 writes FW_DATA into the row, 0 reads the row into FW_DATA. Reads back
       the last value written, and a management CWRITE of FW_CMD compares all
       32 bits.
   * - FW_STATUS
     - [0]
     - BUSY
     - An access is in progress
   * - FW_STATUS
     - [1]
     - DONE
     - The last access has completed, cleared by the next START

A write of FW_CMD with START = 1 sets BUSY and raises csr_exe_fw_req with
csr_exe_fw_we = WRITE, csr_exe_fw_row = ROW and csr_exe_fw_wdata = {FW_DATA_HI,
FW_DATA_LO}. The request is held until exe_csr_fw_done. In that cycle BUSY
clears, DONE and IRQ_STATUS.FW_DONE are set and, for a read, FW_DATA takes
exe_csr_fw_rdata. While BUSY is 1 a write to FW_ROW, FW_DATA_LO, FW_DATA_HI or
FW_CMD is refused (PSLVERR, or FAILED for a management write) and changes
nothing, which keeps the request stable. Reads complete normally, and FW_DATA
holds its previous value until a read access completes. Software polls
FW_STATUS or waits for the interrupt. An access completes no more than four
cycles after csr_exe_fw_req rises, under any inbound traffic (Dardanelles-SUL
Interface Specification, section Inbound execution). dsl_ib_exe clears every
row after reset and serves software accesses only after that, so an access
started just after reset stays busy for about 1,024 cycles.

Event counters
--------------

Each counter is 16 bits wide, reads as zero in bits [31:16], counts one for
every cycle in which its event input is high, stops at 0xFFFF and is cleared by
a write (type RC). CNT_EXE_STALE also adds the count on pack_evt_rsp_flush (0
to 2 responses flushed by the packer at a loss), so it can grow by 3 in one
cycle. An event input that is high in cycle t is counted at the end of cycle
t + 1, so the count can be read from cycle t + 2. A clearing write takes effect
at the end of its last cycle, and an event counted at the same clock edge is
counted after the clear. Software that needs more than 16 bits reads and clears
a counter before it saturates. The counters are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 12 10 22 56

   * - Address
     - Index
     - Name
     - Event input
   * - 0x0400
     - 0
     - CNT_CRC
     - chk_evt_crc
   * - 0x0404
     - 1
     - CNT_SEQ
     - chk_evt_seq
   * - 0x0408
     - 2
     - CNT_DUP
     - chk_evt_dup
   * - 0x040C
     - 3
     - CNT_REPLAY
     - rply_evt_replay
   * - 0x0410
     - 4
     - CNT_RETRAIN
     - rply_evt_retrain
   * - 0x0414
     - 5
     - CNT_MALFORMED
     - unpk_evt_malformed
   * - 0x0418
     - 6
     - CNT_TRK_STALE
     - trk_evt_stale
   * - 0x041C
     - 7
     - CNT_TIMEOUT
     - trk_evt_timeout
   * - 0x0420
     - 8
     - CNT_DENIED
     - exe_evt_denied
   * - 0x0424
     - 9
     - CNT_NOWIN
     - exe_evt_nowin
   * - 0x0428
     - 10
     - CNT_DSTMIS
     - exe_evt_dstmis
   * - 0x042C
     - 11
     - CNT_EXE_STALE
     - exe_evt_stale plus pack_evt_rsp_flush
   * - 0x0430
     - 12
     - CNT_MGT_BAD
     - mgt_evt_bad
   * - 0x0434
     - 13
     - CNT_DECERR
     - axi_evt_decerr, one per burst answered as a whole by the local error
       table (section 5.3)
   * - 0x0438
     - 14
     - CNT_SLVERR
     - axi_evt_slverr, one per burst answered as a whole by the local error
       table (section 5.3). Pieces that fail at tag allocation (link not UP
       with DATA allowed, identifier unset) are not counted.
   * - 0x043C
     - 15
     - CNT_ATTACH
     - lnk_attach
   * - 0x0440
     - 16
     - CNT_DETACH
     - lnk_detach
   * - 0x0444
     - 17
     - CNT_STRAY
     - exe_evt_stray, a B or R at the manager port with no outstanding transaction
   * - 0x0448
     - 18
     - CNT_NTF_SENT
     - mgt_evt_ntf_sent, first sends of notifications
   * - 0x044C
     - 19
     - CNT_NTF_RESENT
     - mgt_evt_ntf_resent, resends of notifications
   * - 0x0450
     - 20
     - CNT_NTF_TMO
     - mgt_evt_ntf_tmo, notification entries that timed out

Interrupts
----------

IRQ_STATUS and IRQ_ENABLE share the bit layout below. A status bit is cleared by
writing 1 (W1C). An event input that is high (for pack_evt_rsp_flush, nonzero)
in cycle t sets its bit at the end of cycle t + 1, at the same edge as the
counter, except FW_DONE, which is set at the end of the cycle in which
exe_csr_fw_done is high. A set wins over a clear
at the same edge. irq is a flop, high in cycle t + 1 when IRQ_STATUS and
IRQ_ENABLE have a common bit set in cycle t. The attach and detach counts of
EVT_STATUS change at the same edge as their counters.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Name
     - Set by
   * - 0
     - ATTACH
     - lnk_attach
   * - 1
     - DETACH
     - lnk_detach (link loss)
   * - 2
     - RETRAIN
     - rply_evt_retrain (retrain requested by the replay unit)
   * - 3
     - FW_DONE
     - A firewall access has completed (exe_csr_fw_done)
   * - 4
     - TIMEOUT
     - trk_evt_timeout
   * - 5
     - DENIED
     - exe_evt_denied
   * - 6
     - NOWIN
     - exe_evt_nowin
   * - 7
     - DSTMIS
     - exe_evt_dstmis
   * - 8
     - MALFORMED
     - unpk_evt_malformed
   * - 9
     - MGT_BAD
     - mgt_evt_bad
   * - 10
     - AXI_ERR
     - axi_evt_decerr or axi_evt_slverr
   * - 11
     - CRC
     - chk_evt_crc
   * - 12
     - NTF_TMO
     - mgt_evt_ntf_tmo (notification acknowledgement timeout)
   * - 13
     - ABORT
     - trk_evt_abort (a tag completed by the abort deadline)
   * - 14
     - STALE
     - trk_evt_stale, exe_evt_stale or pack_evt_rsp_flush (a stale or flushed
       response)

Reset
=====

Every register returns to the reset value of the register table while rst_n is low, and
csr_exe_fw_req, csr_mgt_rsp_valid, mgt_csr_req_ready, apb_pready and irq are
low. A firewall access or management operation in progress at reset is
abandoned without a response. The names, addresses, fields and reset values of
this chapter are available as localparams in rtl/include/dsl_regs.vh (prefix
REG\_ for addresses, RST\_ for reset values) and as C macros with the prefix
DSL\_ in sw/dsl_regs.h. The header also gives the access type of each register
or register group (DSL_ACC\_ followed by its name).
