Thrips-AER architecture
=======================

Thrips-AER is built as a transmit path and a receive path that share the
router port, the tick and the registers. Both paths move two events per
cycle through every stage, so the 128-bit link (one flit, two events, per
cycle each way) is the only rate limit. One clock of 360 MHz and one
active-low asynchronous reset drive the whole block.

.. code-block:: text

   event ports -> thr_ingress -> thr_mcast -> thr_assembler -> thr_send -> thr_tx -> link out
                  port regs      table x2     64 open          contexts     scheduler
                  policer        duplicator   packets          retransmit   framer
                  knockout 32:4                                timer wheel  control, tick-close
                  4 FIFOs
   link in -> thr_rx -------------------------------> thr_reorder -> AXI4-Stream
              parser, contexts, tick tracker          64 bins, delivery
   APB -> thr_regs (registers, error log, statistics, interrupt)

Units
-----

================ ============================================================ ================================
Unit             Contents                                                     Chapter
================ ============================================================ ================================
thr_ingress      Port registers and checks, policer, knockout concentrator,   Ingress
                 shifter and four-bank queue, tick register and markers
thr_mcast        Two table copies through the ECC wrapper, duplicator         Multicast and packet assembly
thr_assembler    64-entry stream CAM, row staging, CRC residue, close queue   Multicast and packet assembly
thr_send         Send contexts, retransmit buffer and directory, timer        Send side
                 wheel, per-peer pause and the unsent backlog bound
thr_tx           Scheduler, framer, control generator, tick-close builder     Transmit back end
thr_resync       Per-peer resync handshake, pair epochs and restarts          Resync unit
thr_rx           Parser and input buffers, receive contexts, tick tracker     Receive path
thr_reorder      Admission, bin staging and store, free list, delivery        Reorder buffer
thr_regs         APB slave, register map, error log, statistics               Thrips-AER interface specification
common           FIFO, CRC step, SECDED, RAM and ECC wrappers, macro models   Thrips-AER common blocks and memories
================ ============================================================ ================================

What passes between units
-------------------------

Units talk through valid/ready handshakes of package types
(``thr_pkg``). Paths that carry two items per cycle use a two-lane form:
lane 0 is the older item, lane 1 is valid only with lane 0, and lane 1 is
taken only with lane 0.

===================== ====================== ====================== ===============================================
From                  To                     Type                   Content
===================== ====================== ====================== ===============================================
thr_ingress           thr_mcast              thr_ing_entry_t x2     Events with emit tick and core, tick markers
thr_mcast             thr_assembler          thr_copy_t x2          One copy per stream, markers
thr_send              thr_assembler          slot number            Free retransmit slots
thr_assembler         thr_send               thr_row_wr_t           Payload rows, two flits each
thr_assembler         thr_send               thr_desc_wr_t          Descriptor at close (length, CRC residue, tick)
thr_assembler         thr_send               thr_close_t            Closed packets and the tick marker, in order
thr_send              thr_tx                 thr_txq_entry_t x2     New data and retransmissions (slot, length)
thr_tx                thr_send               slot number            Packet read; answered with thr_pkt_info_t
                                                                    and the payload flits
thr_send              thr_tx                 stream, tick           Changed streams and the marker, for tick-close
thr_tx                thr_send               stream                 Next-sequence reads for tick-close building
thr_rx                thr_send               thr_ack_in_t           Cumulative, SACK and NAK acknowledgments
thr_rx                thr_tx                 thr_ctrl_item_t        SACK, NAK and RNR requests built from due bits
thr_rx                thr_tx                 per peer               Piggybacked acknowledgment, newest tick-close
thr_tx                thr_rx                 peer, core, sequence   Piggybacked acknowledgment of a header that left
thr_rx                thr_reorder            thr_rob_adm_t          Admission request; answer one cycle later
thr_rx                thr_reorder            thr_event_t x2         Events of admitted packets
thr_rx                thr_reorder            thr_tick_opt_t         Tick closed by every configured peer, error flag
thr_rx                thr_send               thr_rnr_in_t           RNR received from a peer (pause, release tick)
thr_send              thr_tx                 thr_skip_req_t         SKIP of a failed or cleared stream
thr_rx                thr_resync             thr_rs_msg_t           RS_REQ, RS_ACK, RS_CONF received
thr_resync            thr_tx                 thr_rs_msg_t           RS_REQ, RS_ACK, RS_CONF to send
thr_resync            thr_send, thr_tx,      thr_pair_t per peer    Pair up and pair epoch
                      thr_rx
thr_resync            thr_send, thr_rx       peer                   Pair restart, answered when done
thr_regs              every unit with ECC    thr_inject_t           Armed error injection
===================== ====================== ====================== ===============================================

Memories
--------

Every array over 4,096 bits is placed on the ASAP7 SRAM or register-file
macros through the RAM wrappers, with SECDED per 64-bit word where the
plan asks for it. Flop arrays above that size are kept only where two
entries must be written in one cycle, and the reason is written in the
RTL.

=========================== ============== ============= ================================================
Memory                      Words x bits   Kind          Access
=========================== ============== ============= ================================================
Multicast table, 2 copies   4,096 x 64     1-port, ECC   One lookup per lane per cycle, writes both
Retransmit data             1,024 x 256    1-port, ECC   Read and write cycles alternate
Descriptors                 256 x 55       1-port, ECC   Written at close, read per transmission
Send contexts               2,048          1R1W, ECC     Read, modify, write with forwarding
Timer wheel heads, links    1,024, 2,048   1-port        Cursor one slot per 8 cycles, inserts
Receive contexts            2,048          1R1W, ECC     Read, modify, write with forwarding
Tick-close records          64             1R1W          One per peer, worked off by the tick tracker
Reorder data                2,048 x 256    1-port, ECC   Read and write cycles alternate
Reorder block links         512 x 9        1R1W          One read per block drained, one write per block
=========================== ============== ============= ================================================

Each macro-backed memory clears itself by an init sweep after reset. The
top level holds the ports, the credits and the link until every sweep
has ended.

Budgets
-------

================================ ================================== ================================
Item                             Need                               Provision
================================ ================================== ================================
Link                             1 flit per cycle each way          Framer and parser stream 1 flit
                                                                    per cycle
Ingress to assembler             1.75 events per cycle              2 per cycle through every stage
Retransmit write port            ceil(n/2) rows per packet of n     One row every other cycle
                                 flits
NAK recovery                     32 cycles                          See doc/send.rst and
                                                                    doc/transmit.rst
Timeout recovery                 64 cycles after expiry             See doc/send.rst
Clock                            2,778 ps at the slow corner        About two 32-bit adds per stage
================================ ================================== ================================
