The table gives the outcome wherever two requests meet on one register,
table, buffer or resource in the same cycle or the same interval.

.. list-table:: Outcomes of concurrent requests
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Staged-register write and a frame start in the same cycle
     - The frame start uses the state of the cycle before. If COMMIT was
       pending, the write is refused with SLVERR; otherwise it lands in the
       staged set and the frame takes the previous committed set.
   * - COMMIT write and a frame start in the same cycle
     - A chirp-start beat in the cycle in which the write takes effect (the
       cycle before BVALID rises, section 5.1) or later sees it, and an
       earlier one does not.
   * - Table write and a bank swap
     - Cannot meet: table writes are refused from the COMMIT write until the
       commit's frame start, and afterwards while the staging bank is
       referenced or refreshed. A frame always runs with exactly the tables
       that were committed.
   * - CAN value write and the ego unit's sample of it
     - The ego unit samples the visible pair at the start of the ego stage. A
       value write in that cycle is seen by the next frame.
   * - CAN timestamp write and value write
     - The pair becomes visible at the value write; a timestamp written
       without a value write is not visible.
   * - Frame start while a frame is acquiring
     - Only a (0, 0) chirp start begins a frame then (section 5.1); the
       acquiring frame ends with its missing positions counted.
   * - Frame start while one frame waits and one is processing
     - BUSY when both cube buffers are held (section 5.2).
   * - Drop and a record write
     - Records are written in sequence order; a drop of a later frame queues
       its record behind the one being written. An AXI error on a record
       write is RING_ERROR, not a drop.
   * - Doorbell write and a descriptor claim in the same cycle
     - A chirp-start beat in the cycle in which the write takes effect (the
       cycle before BVALID rises, section 5.1) or later sees it, and an
       earlier one does not.
   * - RING_SETUP while a frame is live
     - Refused with SLVERR. A chirp start in the cycle before the write's
       cycle counts as a live frame while ENABLE and RING_READY are 1,
       because its frame start is not yet decided.
   * - RING_SETUP and a chirp start in the cycle before its BVALID rises,
       or later
     - The chirp start sees RING_READY = 1 and the new ring, whose COUNT is
       0. The frame is dropped with NO_DESCRIPTOR, and its record waits for a
       descriptor of the new ring. A chirp start in an earlier cycle is
       discarded and counted in NO_RING_COUNT when ENABLE is 1.
   * - RING_DOORBELL before the first RING_SETUP after a reset
     - Refused with SLVERR, so a later RING_SETUP never wipes accepted
       descriptors.
   * - Chirp starts before the first RING_SETUP after a reset
     - Discarded without a frame or a record (section 5.1), so RING_SETUP
       is never refused because of them.
   * - A watchdog expiry and the stage's end event in the same cycle
     - The end event wins and the frame is kept.
   * - A watchdog expiry and another drop of the same frame in the same
       cycle
     - One drop is recorded. An AXI error on the stage's own traffic wins
       over the watchdog, and a frame already dropped is not timed.
   * - Soft reset while frames are live
     - Live frames are abandoned without records, because the ring is reset
       and must be set up again. A record write in progress when SOFT_RESET
       is written either completes (word 0 written with OWN = 0 and DONE = 1,
       and IRQ.FRAME or IRQ.DROP raised) or leaves DONE = 0 in word 0 and
       raises no interrupt; bytes 64 to 127 of that descriptor may have been
       written. A descriptor read already waiting in the AXI4 master is still
       issued (section 3.2), and no later one is. A soft reset that ends with
       responses missing (section 3.2) changes none of this:
       a late descriptor read is answered to no frame and lets no queued
       claim read, and a late B of a record body is followed by no write of
       word 0.
   * - Pass-1 flush with cube reads in flight
     - An AR already presented completes, every outstanding beat is received
       and discarded, and no reorder-buffer slot is reused before its burst
       has fully returned.
   * - AXI4-Lite read and write in the same cycle
     - Both are served; a read of a register written in the same cycle
       returns the old value.
