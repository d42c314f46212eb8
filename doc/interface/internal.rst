The units exchange data on valid/ready streams whose payload types are
defined in ``tdbs_pkg``. A transfer happens in a cycle with valid and ready
both high; valid, once high, holds with a stable payload until the transfer.
Event ports (``*_valid`` with a tag and fields) are one-cycle pulses.

11.1 Streams
------------

The table lists the streams in pipeline order.

=====================  ============  =====================================================================
Stream                 Type          Content and order
=====================  ============  =====================================================================
ingest → itfm          ing_beat_t    DATA beats of a chirp (index = sample number, DC removed), then its
                                     CHIRP_END with ``zero`` and ``rx_sat``. A MISSING token stands for
                                     ``index`` consecutive missing positions, the first at (``loop``,
                                     ``tx``), in position order among the chirps. FRAME_END last, with
                                     ``drop`` set for a frame dropped during acquisition or with MISSING
                                     at its end; it may follow DATA beats of a chirp with no CHIRP_END,
                                     which are discarded. A frame dropped at its start sends nothing.
itfm → rfft            smp_t         Per closed chirp: RX 0 to 3 in turn, samples 0 to N_s − 1, zeroing
                                     and weighting applied, ``last`` on sample N_s − 1 of each RX.
                                     MISSING and FRAME_END tokens pass in order. A MISSING run stays one
                                     token, its position count in ``index``. FRAME_END carries the
                                     frame's interference burst count in ``sample[15:0]``.
rfft → cube            rbin_t        Per RX: the N_r bins in bit-reversed order, ``bin`` holding the
                                     natural bin number, ``last`` on the RX's final bin. Tokens pass in
                                     order, each in one cycle. A MISSING run stays one token, its
                                     position count in ``sample[9:0]``. The cube writer takes a run in
                                     at most N_tx cycles.
cube → dfft            col_smp_t     Section 8.1 order; ``first``/``last`` mark a column's first and last
                                     sample.
dfft → cfar, dbf       dop_smp_t     Bit-reversed Doppler position, then range offset, then channel;
                                     ``dop`` holds the natural bin, ``col`` the column, and
                                     ``first``/``last`` mark a column's first and last sample. Both
                                     consumers take each sample in the same cycle. After a frame's last
                                     column, dbf holds its ready low until its pipeline is empty (about
                                     45 cycles), so the TX count can change between frames.
cfar → dbf             cfar_dec_t    One decision per cell with its POWER, range then natural Doppler
                                     order, ``last`` on the frame's final cell. Rows 4 to 7 of a column
                                     leave only after the next column's Doppler samples have all been
                                     taken; those of the last column follow the frame's final column.
dbf → ego              det_t         Detected cells in decision order, all sent before pass 1 reports
                                     done; ``last`` on the frame's final detection. A frame without
                                     detections sends none.
dbsm → grid            polar_t       One mapped cell per cell of the cell map, in cell-map order. The
                                     grid takes at most one cell every other cycle, because each merge
                                     reads and writes a word of its one-port grid RAM.
dbsm → dma             img_beat_t    75 beats a row (8 pixels a beat, pixel 8i in bits 15:0), rows 0 to
                                     N_r − 1; ``last`` on the frame's final beat.
dbsm → dma             list_beat_t   One beat per target entry (``entry`` = 1); the frame's final beat
                                     has ``last`` = 1 and may be a terminator with ``entry`` = 0.
grid → dma             grid_beat_t   32 beats a row, rows 0 to 255 of the written grid; ``last`` on the
                                     final beat.
=====================  ============  =====================================================================

11.2 DMA clients
----------------

A write client raises AW (address, length − 1) only when every beat of the
burst is in its own buffer, and presents the burst's W beats in AW order once
its AW is taken. B responses return on the client's ``b_valid`` pulse with
the response code. A read client raises AR (address, length − 1, slot) only
when it has room for every beat, because R beats are delivered on a
``r_valid`` pulse with no ready. The cube reader's slot is the AXI ID; the
cell-map reader always uses ID 16.

The image, grid and list streams enter the dma through a skid buffer each,
so their ready comes from a register. A pass-2 flush or soft reset clears
these skids at the end of every cycle in which it is high, and a beat taken
in such a cycle is discarded, because its producer drops it in the same
cycle. Counting the flush's first cycle as cycle 0 and the first cycle after
it as cycle n, ready in cycle 0 still follows the skid's state, is low from
cycle 1 to cycle n and rises in cycle n + 1. A beat offered from cycle n on is
held until taken and written to its own frame's buffers.

11.3 Stage control
------------------

The table lists the control events between ctl and the units.

============================  ==============================================================
Event                         Meaning
============================  ==============================================================
ctx[tag]                      Valid from the frame start until the frame's record is handed
                              to the host. Units look sizes, addresses and banks up by tag.
ingest frame_start            A chirp start began a frame; ctl's ``start_ok`` and
                              ``start_tag`` of that cycle say whether it acquires and under
                              which tag. The pulse comes from a register two cycles after
                              the chirp-start beat. ctl's time input is delayed by one
                              cycle, so it takes T_START from the beat's cycle.
ingest frame_end              The acquiring frame ended; carries its counters and the
                              MISSING decision. Not reported for a frame dropped at its
                              start.
ingest overflow               A beat could not be stored; ingest has dropped the frame.
ctl acq_drop                  Drop the acquiring frame now (DESC_ERROR). A one-cycle pulse
                              that applies to the frame acquiring before any frame start in
                              the same cycle. Ingest ignores it in a frame_start cycle,
                              because that frame has already ended there.
rfft sat, dfft sat            Per-frame saturation counts, saturating at 65,535, at the
                              frame's last output (rfft: the cycle after its FRAME_END is
                              transferred; dfft: after the frame's last Doppler sample).
cube cube_done                Every B of the frame's cube writes has returned after its
                              FRAME_END; ``err`` when any was not OKAY. Reported for every
                              frame that acquired, dropped or not.
ctl p1_start                  Read the cube of this tag (pass 1).
cube rd_done                  Every cube read of the frame has returned, so the buffer is
                              free; ``err`` when any R beat was not OKAY. Not reported for a
                              flushed frame.
cube rd_idle (level)          The reader holds no frame, outstanding read or buffered sample.
                              ctl gives p1_start only while it is high, and a pass-1 flush
                              ends when it is high.
cfar stat                     Detection count and overflow count of the frame.
dbf p1_done                   Every cell-map B has returned and every detection was sent;
                              ``err`` when a cell-map B carried SLVERR or DECERR. No p1_done
                              for a flushed frame. dbf takes the next frame's first decision
                              no earlier than the cycle of p1_done.
ctl ego_start, ego valid      Ego stage start and result; the result holds until the next.
ctl p2_start                  Start pass 2 of this tag (dbsm and grid). ``frame_time`` (the
                              frame's T_LAST) and ``grid_restart`` are valid with the pulse
                              and held.
dbsm p2_done, grid grid_done  Pass-2 streams are complete.
dma out_done                  Every B of the frame's image, grid and list writes has
                              returned.
ctl flush (level)             Drop the stage's frame: consume and discard inputs (dfft and
                              dbf hold their ready low instead, section 11.4), issue no new
                              requests, finish owed W beats with strobes off, receive all
                              outstanding responses. Held until the stage's units are idle.
                              A raised valid, AW or AR is held until taken, even in a flush,
                              except on the image, grid and list streams: their dma skids
                              clear in the pass-2 flush cycle, so a beat may drop there. The
                              dma latches a pass-2 flush of any length and holds it for its
                              image, grid and list writers until each is idle, so a burst
                              open at the flush closes with its full length and the next
                              frame's bursts start whole. dbf also accepts a pass-1 flush or
                              soft reset of any length. It holds it for its cell-map writer
                              until the owed W beats are sent and every B has returned, so
                              the next frame's cell map starts in an empty buffer, and its
                              detection queue stays empty over the same cycles. The
                              cube → dfft, dfft → cfar and dbf, cfar → dbf and dbsm → grid
                              streams are flushed at both ends together, and their producers
                              drop queued beats from cycle 1 (section 11.4).
ctl soft_reset (level)        As flush for every unit, then clear all frame state. The cube
                              writer discards its input and queued pairs, raises no new AW,
                              sends the remaining W beats of granted bursts with strobes off,
                              drops complete bursts whose AW was never raised, and reports no
                              cube_done. Its AW and W side acts on the soft reset from the
                              cycle after it rises (section 11.4). itfm's ``o_beat_ready`` is
                              a register output. In the first cycle of a soft reset it keeps
                              its earlier value, and a beat taken in that cycle is discarded.
                              It is low from the second cycle of the soft reset to the first
                              cycle after it, so itfm takes no beat while ingest clears its
                              output.
tbl_wr, tbl_refresh           Table word write into a bank; copy the other bank into the
                              named bank, with ``refresh_busy`` high from at most the second
                              cycle after the command until the copy is done (one cycle for
                              the calibration table). A flush or soft reset does not stop a
                              refresh; only a hardware reset does.
============================  ==============================================================

11.4 Ports around a flush
-------------------------

No unit passes an input to an output without a register, so a flush or soft
reset reaches a unit's ready and valid outputs one cycle after it rises. The
table lists what these ports show in the cycles around it. Cycle 0 is the
first cycle with the flush or soft reset high, and cycle n is the first
cycle after it, as in section 11.2.

=====================================  ========================================================
Port                                   Cycles around a flush or soft reset
=====================================  ========================================================
ingest ``o_axis_tready``               High in cycle 0 and low from cycle 1 until the cycle after
                                       the soft reset falls. A beat taken in cycle 0 is
                                       discarded. The top holds the block's ready low while
                                       ``i_rst_n`` is low.
ingest ``o_frame_start``               May pulse in cycle 0 for a start decided before the soft
                                       reset. The top masks it from ctl, and ingest drops the
                                       frame with the rest of its state.
rfft ``o_smp_ready``                   Keeps its earlier value in cycle 0, then high from cycle 1
                                       to the cycle after the soft reset falls. A sample taken in
                                       any of these cycles is discarded.
dfft ``o_col_ready``                   From a register. Keeps its earlier value in cycle 0 of a
                                       pass-1 flush or soft reset, is low from cycle 1 to cycle n
                                       and rises in cycle n + 1 at the earliest (cube
                                       ``o_col_valid`` is low over the same cycles). A column taken
                                       in cycle 0 is discarded, and every column taken from cycle
                                       n + 1 on is processed.
dfft ``o_dop_valid``                   Follows the output queue in cycle 0, where a sample may be
                                       taken. Low from cycle 1 to cycle n, while the queued samples
                                       are dropped.
cube ``o_wr_aw_valid``                 An AW may still rise in cycle 0 and is then held until
                                       taken. No new AW from cycle 1 until the cycle after the
                                       soft reset falls. Complete bursts whose AW was never
                                       raised are dropped. A soft reset shorter than the drain
                                       does not end it: the abandoned frames' queued jobs,
                                       frame ends and bursts without an AW are still dropped
                                       after it falls, and a job caught mid-way stops at its
                                       next burst boundary. Work of a later frame is written
                                       normally.
cube ``o_wr_w`` (strobes)              A beat first offered in cycle 0 keeps its strobes. Beats
                                       first offered from cycle 1 until the cycle after the soft
                                       reset falls have them off.
cube ``o_col_valid``                   Follows the pair queue in cycle 0, where a sample may be
                                       taken. Low from cycle 1 until the cycle after the flush
                                       falls, while the queued pairs are dropped.
cube ``o_cube_done_valid``             From a register. A done decided before a soft reset can
                                       still show in cycle 0. None is decided in a soft-reset
                                       cycle, and none follows for a frame that it abandons.
cube ``o_rd_done_valid``               From a register. A done decided before a pass-1 flush or
                                       soft reset can still show in cycle 0. None is decided in
                                       a cycle of either, and none follows for the stopped frame.
grid ``o_grid_valid``                  Follows the beat queue in cycle 0, where a beat may be
                                       taken. Low from cycle 1 until the cycle after the grid's
                                       abort ends (the abort lasts until its units are idle),
                                       while the queued beats are dropped.
grid ``o_pt_ready``                    From a register. Follows the grid's state in cycle 0, is
                                       high from cycle 1 to cycle n, and a cell taken in any of
                                       these cycles is discarded. dbsm ``o_pt_valid`` is low
                                       from cycle 1 to cycle n, so the next frame's first cell
                                       is offered from cycle n + 1 on.
grid ``o_grid_done_valid``             From a register. A done decided before the flush can still
                                       show in cycle 0. None is decided in a flush cycle.
dbsm stream valids                     ``o_pt_valid``, ``o_list_valid`` and ``o_img_valid`` behave
                                       as grid ``o_grid_valid``, with the flush in place of the
                                       abort.
dbsm ``o_cm_ar_valid``                 An AR high in cycle 0 is held until taken. No new AR
                                       rises from cycle 1 until the next frame starts. The R
                                       beats of every AR raised before the flush, taken before
                                       or during it, are received and discarded, and
                                       ``o_idle`` stays low until the last of them has arrived.
dbsm ``o_p2_done_valid``               From a register, a cycle after the frame completes. A
                                       done decided before the flush can still show in cycle 0.
                                       None is decided in a flush cycle.
dbf ``o_dop_ready``                    From a register. Keeps its earlier value in cycle 0, then
                                       low from cycle 1 to cycle n. A sample taken in cycle 0 is
                                       discarded.
dbf cell-map writer                    Latches a pass-1 flush or soft reset in cycle 0. Let cycle
                                       i be the first cycle from cycle 0 on in which the writer
                                       is idle (no cell or beat buffered, no AW waiting, no W
                                       beat owed, no B outstanding). The writer acts on the
                                       flush from cycle 0 to cycle i, or to cycle n − 1 if that
                                       is later, and this is the held flush. Cycle h is the
                                       first cycle after it, so h is n unless the writer still
                                       owes beats or responses at the end of the flush.
dbf ``o_dec_ready``                    From a register. As without a flush in cycle 0, then low
                                       from cycle 1 until the held flush ends (to cycle h),
                                       rising in cycle h + 1 at the earliest. cfar drops its
                                       held decisions from cycle 1, so no decision waits on this
                                       ready across a flush. A decision taken in cycle 0 is
                                       discarded, and every decision taken from cycle h + 1 on
                                       is processed.
dbf ``o_det_valid``                    From a register. Follows the detection queue in cycle 0,
                                       where a detection may be taken. The queue and the
                                       detection being formed are dropped at the end of cycle 0,
                                       and the queue is held empty to cycle h, so the output is
                                       low from cycle 1 to cycle h + 1 at least. Every detection
                                       offered after cycle 0 comes from a decision taken from
                                       cycle h + 1 on.
dbf ``o_cm_aw_valid``                  An AW high in cycle 0 is held until taken. No new AW
                                       rises from cycle 1 to cycle h.
dbf ``o_cm_w`` (strobes)               A beat first offered in cycle 0 keeps its strobes. Beats
                                       first offered from cycle 1 to cycle h have them off. The
                                       writer offers no beat of the flushed frame from cycle h
                                       on, and the next frame's first beat enters an empty
                                       buffer.
dbf ``o_idle``                         High only in a cycle in which the cell-map writer is
                                       idle, so the held flush is low from the next cycle. ctl
                                       ends the pass-1 flush or soft reset only after a cycle
                                       with ``o_idle`` high (section 11.3), so in the block the
                                       held flush adds no cycle. The exception is a soft reset
                                       that ends with responses missing (section 3.2), after
                                       which the writer keeps the flush until they return.
dma image, grid and list writers       Latch a pass-2 flush or soft reset in cycle 0. Let cycle
                                       i be the first cycle from cycle 0 on in which the three
                                       writers are idle (no open burst, no burst waiting for
                                       its AW or W beats, no B outstanding). The writers act on
                                       the flush from cycle 0 to cycle i, or to the last cycle
                                       of the input flush if that is later.
dma writer AW and W                    A burst open in cycle 0 is filled to its full 16 beats
                                       with blank beats, one in each flush cycle in which its
                                       writer's data and header queues have room, and closes
                                       with AWLEN 15. Bursts whose AW is taken in a flush cycle
                                       of the writers have all strobes off, and bursts granted
                                       earlier keep theirs.
dma stream readies                     ``o_img_ready``, ``o_grid_ready`` and ``o_list_ready``
                                       behave as in section 11.2. The writers take no beat from
                                       the skids while only the held flush is high, so each
                                       skid keeps at most two beats of the next frame until
                                       then. The first of them opens a burst at the start of
                                       its frame's buffer.
dma ``o_out_done_valid``               From a register. A done decided before the flush can
                                       still show in cycle 0. None is decided in a flush cycle
                                       of the writers.
dma ``o_idle``                         High only in a cycle in which the writers are idle, so
                                       the held flush is low from the next cycle. ctl ends the
                                       pass-2 flush or soft reset only after a cycle with
                                       ``o_idle`` high (section 11.3), so in the block the held
                                       flush falls with it or earlier and adds no cycle. The
                                       exception is a soft reset that ends with responses
                                       missing (section 3.2), after which the writers keep the
                                       flush until those responses return.
=====================================  ========================================================

