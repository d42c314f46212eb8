=====================================
Talavera-DBS Interface Specification
=====================================

.. contents::
   :local:
   :depth: 1

1. Overview
===========

Talavera-DBS turns the ADC stream of one 3-TX, 4-RX corner radar into a polar
Doppler-beam-sharpened image, a world-aligned occupancy grid and a list of
moving targets, once per frame. The block has one clock (``i_clk``, 333 MHz)
and one synchronous active-low reset (``i_rst_n``). Frame outputs are written
to host buffers through one AXI4 master, and each frame is reported to the host
as a record in a descriptor ring.

A frame is acquired while its chirps arrive: samples are range-transformed and
stored in a cube buffer in DRAM. After the last chirp the cube is read back
(pass 1: Doppler FFT, CFAR, beamforming, cell map), the sensor velocity is
estimated (ego), and the cell map is mapped to azimuth (pass 2: image, grid,
target list). The record is written last and the interrupt follows.

This document is the reference for the reference model and the tests. Every
value that verification compares is defined here to the bit.

2. Ports
========

All ports are synchronous to ``i_clk``. The table lists every port with its
width and the value it takes while ``i_rst_n`` is low.

.. list-table:: Top-level ports of tdbs_top
   :header-rows: 1
   :widths: 28 6 8 12 46

   * - Port
     - Dir
     - Width
     - Reset value
     - Description
   * - ``i_clk``
     - in
     - 1
     - n/a
     - Clock, 333 MHz
   * - ``i_rst_n``
     - in
     - 1
     - n/a
     - Synchronous reset, active low
   * - ``i_time_ns``
     - in
     - 64
     - n/a
     - Free-running time in nanoseconds, same time base as the CAN timestamps
   * - ``i_s_axis_tvalid``
     - in
     - 1
     - n/a
     - ADC stream beat valid
   * - ``o_s_axis_tready``
     - out
     - 1
     - 0
     - High whenever the block is out of reset and no soft reset is draining,
       and in the first cycle of a soft reset (section 11.4)
   * - ``i_s_axis_tdata``
     - in
     - 128
     - n/a
     - Four RX samples of one sample instant (section 6.1)
   * - ``i_s_axis_tuser``
     - in
     - 12
     - n/a
     - Chirp start, TX index, loop index, CRC error (section 6.1)
   * - ``i_s_axil_aw*``, ``i_s_axil_w*``, ``o_s_axil_b*``
     - 
     - 16/32
     - ready 0, valid 0
     - AXI4-Lite write channels: ``awaddr`` 16 b, ``awprot`` 3 b, ``wdata`` 32 b, ``wstrb`` 4 b, ``bresp`` 2 b
   * - ``i_s_axil_ar*``, ``o_s_axil_r*``
     - 
     - 16/32
     - ready 0, valid 0
     - AXI4-Lite read channels: ``araddr`` 16 b, ``arprot`` 3 b, ``rdata`` 32 b, ``rresp`` 2 b
   * - ``o_m_axi_aw*``
     - out
     - 
     - valid 0
     - ``awid`` 5, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3 (always 4), ``awburst`` 2 (always INCR), ``awcache`` 4 (0011), ``awprot`` 3 (000), ``awlock`` 1 (0)
   * - ``o_m_axi_w*``
     - out
     - 
     - valid 0
     - ``wdata`` 128, ``wstrb`` 16, ``wlast`` 1
   * - ``i_m_axi_b*``
     - in
     - 
     - ready 0
     - ``bid`` 5, ``bresp`` 2; ``o_m_axi_bready`` is high outside reset
   * - ``o_m_axi_ar*``
     - out
     - 
     - valid 0
     - ``arid`` 5, ``araddr`` 40, ``arlen`` 8, ``arsize`` 3 (4), ``arburst`` 2 (INCR), ``arcache`` 4 (0011), ``arprot`` 3 (000), ``arlock`` 1 (0)
   * - ``i_m_axi_r*``
     - in
     - 
     - ready 0
     - ``rid`` 5, ``rdata`` 128, ``rresp`` 2, ``rlast`` 1; ``o_m_axi_rready`` is high outside reset
   * - ``o_irq``
     - out
     - 1
     - 0
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

The exact port names follow the pattern ``i_s_axil_awvalid``,
``o_s_axil_awready``, ``o_m_axi_awvalid``, ``i_m_axi_awready`` and so on:
inputs carry ``i_`` and outputs ``o_``.

2.1 AXI4 master usage
---------------------

Every burst is INCR with 16-byte beats, at most 16 beats, and never crosses a
256-byte boundary. The master accepts every R and B beat at once (``rready`` and
``bready`` are high outside reset). At most 16 reads and 16 writes are
outstanding. Write data follows AW order, and a burst's W beats are issued
back to back once the master has granted its AW internally; a W beat may
reach the bus before its AW handshake, as AXI allows. The master never issues
AW before the burst's data is buffered. Read data may return out of order across IDs and
interleaved beat by beat; it must be in order within an ID.

The table lists the IDs.

.. list-table:: AXI IDs
   :header-rows: 1

   * - Channel
     - ID
     - Client
   * - read
     - 0 to 15
     - cube reader, one ID per reorder-buffer slot
   * - read
     - 16
     - cell-map reader
   * - read
     - 17
     - descriptor reader
   * - write
     - 0
     - cube writer
   * - write
     - 1
     - cell-map writer
   * - write
     - 2
     - image writer
   * - write
     - 3
     - grid writer
   * - write
     - 4
     - target-list writer
   * - write
     - 5
     - record writer

3. Reset
========

3.1 Hardware reset
------------------

There is one clock domain. From the first rising edge of ``i_clk`` with
``i_rst_n`` low until ``i_rst_n`` rises, no port accepts a
transfer (``o_s_axis_tready``, ``o_s_axil_awready``, ``o_s_axil_wready``,
``o_s_axil_arready``, ``o_m_axi_bready`` and ``o_m_axi_rready`` are low) and
no valid is driven (``o_s_axil_bvalid``, ``o_s_axil_rvalid``,
``o_m_axi_awvalid``, ``o_m_axi_wvalid``, ``o_m_axi_arvalid`` are low). The
reset must be held for at least 2 cycles. The AXI4 interconnect port and the
AXI4-Lite master must be reset together with the block, as AXI requires,
because a reset in mid-burst abandons owed W beats and outstanding responses.

After reset every register holds its reset value (section 4), the ring is not
set up (``RING_READY`` is 0, so no frame starts until a ``RING_SETUP`` is
accepted), no frame is live, all counters are zero and ``o_irq`` is low. Ports
accept transfers from the first cycle after ``i_rst_n`` rises.

3.2 Soft reset
--------------

Writing 1 to ``CTRL.SOFT_RESET`` recovers from ``FATAL`` or ``RING_ERROR``
without resetting the shared interconnect. The block stops starting frames
and issuing requests, holds ``o_s_axis_tready`` low from the cycle after
``o_s_axil_bvalid`` rises for the write (a beat taken in the cycle in which it
rises is discarded, section 11.4), and drains the AXI4 master: granted bursts
send their remaining W beats with all strobes off, and every outstanding R and
B response is received and discarded. No AW or AR rises more than 4 cycles
after the write takes effect, except for the following:

* a burst handed to the AXI4 master by the cycle in which ``o_s_axil_bvalid``
  rises, which is still issued in its turn, once the interconnect's ready and
  a free one of the 16 outstanding bursts of its channel allow it;
* word 0 of a record in progress (section 10);
* one burst per image, grid and list writer that closes its open burst with
  all strobes off.

When the master is idle, all frame state (contexts, record queue, ring
indices, descriptor count, frame counters, ``NO_RING_COUNT``, ``FATAL``,
``RING_ERROR``, ``RING_ERROR_INFO``, ``RING_READY``) is reset, ``SOFT_RESET``
reads 0 again and the ring must be set up anew before a frame can start.
Registers other than status keep their values, tables keep their contents,
and the AXI4-Lite port keeps working throughout. ``IRQ_STATUS`` keeps its
bits. A pending COMMIT, the table banks and any refresh in progress are kept
across a soft reset.

The drain is bounded by ``FATAL_TIMEOUT`` cycles from the cycle of the
``SOFT_RESET`` write (0 waits without a bound). If responses are still
missing then, the soft reset ends with ``STATUS.HARD_RESET_REQUIRED`` set:
the master stays idle, ``o_s_axis_tready`` is high and every beat is
discarded, and only a hardware reset of the block together with its
interconnect port clears the state. Frame state is cleared as well when the
drain expires, and further SOFT_RESET writes are ignored while
HARD_RESET_REQUIRED is set. A lost response cannot be recovered in any other
way.

4. Registers
============

The AXI4-Lite slave decodes 16 address bits. Registers are 32 bits wide and
word aligned; byte strobes other than all ones are treated as all ones.
Unmapped addresses read 0 and return OKAY; writes to them are ignored.
``awprot`` and ``arprot`` are ignored. The slave accepts one write and one read
at a time, needs both AW and W before it responds, and answers in at most
4 cycles, so it never waits on the datapath.

Access types: RW read/write, RO read only (writes ignored), W1S write 1 to set,
W1C write 1 to clear, WO write only (reads 0). *Staged* registers are RW
registers whose value is copied into a frame's context at the frame start
that follows a ``COMMIT`` (section 5.2). *Live* registers act at once.

.. include:: interface/registers.rst

5. Frames
=========

.. include:: interface/frames.rst

6. Memory and stream formats
============================

.. include:: interface/formats.rst

7. Acquisition arithmetic
=========================

.. include:: interface/acquisition.rst

.. include:: interface/itfm.rst

8. Pass-1 arithmetic
====================

.. include:: interface/pass1.rst

9. Ego, pass-2 and grid arithmetic
==================================

.. include:: interface/pass2.rst

10. Concurrent requests
=======================

.. include:: interface/ordering.rst

11. Internal interfaces
=======================

.. include:: interface/internal.rst
