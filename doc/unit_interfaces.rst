Unit interfaces
===============

The bridge is split into units that meet only through the signals below.
``rtl/hb_iocb.sv`` wires them and ``rtl/hb_pkg.sv`` holds every shared type.
A signal is named ``source_destination_meaning`` and ends in a stage suffix.
``_q`` marks a flop output, ``_s0`` a value computed in the current cycle
from flop state, and ``_s1`` a value that belongs to a request accepted one
cycle earlier. A unit may build its outputs named ``_q`` only from flops.

Every handshake below is valid/ready. Valid never depends on ready, and a
transfer takes place in a cycle where both are high.

Conventions
-----------

* Active-low asynchronous reset ``rst_n`` reaches every unit already
  synchronized by ``hb_reset_sync``. While it is low every valid and ready
  is low.
* A line index (0 to 31) names a line buffer and the same index names its
  RAM words: word ``w`` of line ``l`` sits at RAM address ``{l, w}``.
* A tracker index (0 to 31) names a tracker entry. Placement returns both.
* A span is a contiguous byte range ``byte_lo..byte_hi`` inside one line.
  ``hb_pkg::span_mask`` turns it into a 64-bit byte mask.
* Per-line status vectors have one bit per line index.
* A fill beat, a device word and a line RAM read carry their line twice, as
  the index, which forms the RAM address, and as one bit per line
  (``line_onehot``). A write response and a snoop take carry only the bits.
  A fill beat and a write response give an error as the line's bit too
  (``err_onehot``), and a device word carries its word as one bit per word
  as well (``word_onehot``). The per-line logic and the slot selects use
  the bits, so that neither an index nor an error bit drives every line.

Ingress to line buffer: pieces
------------------------------

``ing_lb_piece_valid_q[p]`` and ``ing_lb_piece_q[p]`` (``piece_t``) offer the
next piece of port ``p``. Pieces of a port are offered in burst and address
order. ``lb_ing_piece_ready_s0[p]`` takes it. At most one port is taken per
cycle, and in that cycle ``lb_ing_place_s0`` (``place_t``) holds the tracker
entry and line chosen for it. The ingress stores the placement in a per-port
FIFO that its W path reads in the same order.

The ingress never offers a piece whose beats would put the port more than 16
W beats ahead of the data it has received, counting beats of placed pieces
whose data are not yet complete. A single piece longer than that is offered
only when no placed piece of the port is waiting for data.

Tracker free entry
------------------

``trk_lb_free_valid_q`` and ``trk_lb_free_idx_q`` name one free tracker
entry. The line buffer places a piece only while ``trk_lb_free_valid_q`` is
high, and then uses that index. ``lb_trk_alloc_valid_s0`` and
``lb_trk_alloc_s0`` (``trk_alloc_t``) tell the tracker in the same cycle.
The tracker writes the entry and its dependency row at the clock edge.

The row holds every live entry of the same port that is strict, or that has
the same ID, or every live entry of the port when the new piece is strict.
A non-coherent piece leaves out the live entries with its own B entry index
(``piece_t.bq``), which are the other pieces of its burst, so those pieces
commit in any order. Coherent pieces of one burst keep their placement
order.

Device data words
-----------------

``ing_lb_word_valid_q[p]`` and ``ing_lb_word_q[p]`` (``dev_word_t``) carry a
128-bit word of device data with 16 byte enables, already steered to the
byte lanes of its line word. ``lb_ing_word_ready_s0[p]`` takes it.
The line buffer writes the enabled bytes into the pending slot of each byte
(``!sel``) at the clock edge of the transfer, and records them in the line's
pending strobe mask. The tracker sees the same transfer as
``ing_trk_word_fire_s0[p]`` with the word. ``piece_end`` marks the last word
of a piece, which makes the entry's data complete. ``burst_err`` on that word
makes the entry answer SLVERR. A word may carry no enabled byte, which
happens when a piece ends with null strobes.

The line buffer never takes a device word for a RAM word that the read port
reads in the same cycle. Fill words have priority over device words in each
slot array. Words of both ports are taken in one cycle when they write
different slot arrays, and otherwise the ports alternate.

Retire: commit and drop
-----------------------

``trk_lb_retire_valid_s0[p]`` and ``trk_lb_retire_s0[p]`` (``retire_t``) retire
one entry of port ``p``, and both ports may retire in one cycle.
``trk_lb_retire_lines_s0[p]`` carries the same retire as a line bit (bit
``line`` set while ``trk_lb_retire_valid_s0[p]`` is high, all zero
otherwise), and the line buffer selects the retired line with it. An entry retires
when its data are complete, its dependency row is clear and either it is
poisoned (``drop`` set) or its line's bit in ``lb_trk_commit_ok_q`` is high
and its line's bit in ``lb_trk_line_err_q`` is low.
For a commit the line buffer flips ``sel`` over the pending strobes inside the
span, marks those bytes dirty and clears the span from the pending masks.
For a drop it only clears the span from the pending masks. Both take effect
at the clock edge. The two retires of one cycle always have disjoint spans.

A commit never waits for a device signal. Every retire of an entry of port
``p``, commit or drop, raises ``trk_ing_retire_valid_s0[p]`` in the same
cycle with ``trk_ing_retire_s0[p]`` (``piece_retire_t``). Its ``bq`` field is
the B entry index that the piece carried at placement, and ``err`` is set when
the entry was dropped or its burst had a WLAST error.

Device B entries
----------------

Each port reserves a B entry at every AW handshake, including bursts that
end in a decode error or reach a disabled port. A port has ``BQ_DEPTH``
entries (``NUM_TRK + 8``, 40 at full size), and its ``dev_awready`` is low
while all of them are reserved. The entry index travels with the burst and
with every piece of it. Bs leave in AW acceptance order.

An entry holds the burst's ID, its decode result, the number of its pieces
that are still live and an OR of their errors. The count is loaded with the
burst's piece count when the burst leaves decode and falls by one at every
retire that names the entry. The B of a normal burst is valid once the burst
has left decode and the count is zero. BRESP is OKAY, or SLVERR when any of
its pieces was dropped or the burst had a WLAST error.

Error bursts (decode, burst or disabled-port errors) get no piece. Their
entry waits until the W consumer has taken all AWLEN+1 beats of the burst,
and then answers the decode result (DECERR or SLVERR).

A non-coherent burst counts against the admission limit of its port from the
cycle it leaves decode until its last live piece retires. The burst held in
decode counts as well, so a port accepts no AW while ``NC_BURSTS_MAX`` (2)
non-coherent bursts are counted, and the decode stage never holds a
non-coherent burst back. The count drops two cycles after the retire.

Tracker to line buffer: per-line status
---------------------------------------

These are computed from tracker flops every cycle.

=============================  ===================================================
signal                         bit ``l`` is high when line ``l`` holds
=============================  ===================================================
``trk_lb_line_head_s0``        a live, unpoisoned entry with an empty row
``trk_lb_line_ready_s0``       a live, unpoisoned entry with an empty row and
                               complete data
``trk_lb_line_data_done_s0``   no live entry whose data are incomplete
``trk_lb_rack_hold_s0``        an entry that was ready when the line became owned
                               and has not retired, or the line's
                               ``lb_trk_owned_set_q`` bit is high this cycle
=============================  ===================================================

Line buffer to tracker: per-line events
---------------------------------------

``lb_trk_commit_ok_q[l]`` is high while line ``l`` may commit. A coherent
line may commit while it is owned (fill written, or MakeUnique answered) and
no snoop holds it. A non-coherent line may commit once its WriteNoSnoop has
an OKAY response.

``lb_trk_line_err_q[l]`` is a one-cycle pulse when the line's ownership
request or WriteNoSnoop gets an error response. The tracker poisons every
live entry of the line, and a poisoned entry poisons every entry whose row
holds it. The port's stream is marked in the sticky drop state (see below).
The other pieces of a non-coherent burst are not in the row of a failed
piece, so a WriteNoSnoop error drops that piece and the later bursts of its
stream, while the other pieces of the same burst may still commit.

``lb_trk_owned_set_q[l]`` is a one-cycle pulse in the first cycle the line
reads as owned. The tracker latches, for every ready entry of the line, that
RACK must wait for it.

Sticky drop
-----------

When an entry of port ``p`` is poisoned, by a line error, by spread or at
placement, the tracker marks its stream. A strict entry marks the whole port
and any other entry its ID. ``trk_reg_drop_sticky_q[p]`` is high while any mark of
the port is set. Every later piece of a marked stream is poisoned at
placement until ``reg_trk_drop_clear_q[p]`` pulses, and a strict piece placed
while any ID of the port is marked is poisoned too. A mark set in the cycle
of the clear pulse stays. A piece of a failed non-coherent burst that is
placed after the mark is dropped by it like any later piece of the stream.

Line buffer to ACE engine
-------------------------

``lb_ace_own_valid_q`` and ``lb_ace_own_q`` (``own_req_t``) request ownership
of a line with ReadUnique or MakeUnique. ``ace_lb_own_ready_s0`` takes it.

``lb_ace_wr_valid_s0`` and ``lb_ace_wr_q`` (``wr_req_t``) request a WriteBack
(full line, visible image), an Evict (no data) or a WriteNoSnoop (pending
image, with the strobes in ``strb``). ``ace_lb_wr_ready_s0`` takes it.
``lb_ace_wr_valid_s0`` is low for one cycle after every AC handshake
(``snp_lb_freeze_s0``) while the request stays in the output register, so
the engine must not expect a raised valid to stay high.

A WriteNoSnoop is requested only while ``trk_lb_line_ready_s0`` of its line is
high. WriteBack and Evict requests wait in one ring and WriteNoSnoop requests
in another, and the two take turns for the output register. While
``reg_all_drain_q`` is high (an apply drains) a queued WriteNoSnoop goes ahead
of every queued WriteBack or Evict. A request already in the output register
stays there.

A fully written owned line does not request its WriteBack while a coherent
piece on ``ing_lb_piece_q`` of either port has its address, unless the line
has a close reason: a read (``rdp_lb_line_close_s0``), low water, idle expiry
or a non-coherent piece of the same address. A closed line goes through
closing to its WriteBack. ``reg_lb_close_windows_q`` closes such a line only
once no coherent piece on ``ing_lb_piece_q`` has its address.

``ace_lb_fill_valid_q`` and ``ace_lb_fill_q`` (``fill_t``) carry one R beat of
an ownership request, already registered in the engine. The line buffer
never refuses it. A beat with ``has_data`` writes all 16 bytes of the word
into the visible slot of each byte (``sel``). The beat with ``last`` ends the
request. With ``err`` the line fails, else it becomes owned at that clock
edge and ``pass_dirty`` marks the image dirty. A MakeUnique answer is one
beat with ``last`` and without ``has_data``.

``ace_lb_wr_resp_valid_q`` and ``ace_lb_wr_resp_q`` (``wr_resp_t``) end a
write transaction of the line. After a WriteBack or Evict the line is free.
After a WriteNoSnoop the line's entry may commit (OKAY) or is dropped (error).

``lb_ace_rack_ok_s0[l]`` is high when RACK for the line's finished ownership
request may be sent, which is while the line is owned, closing or evicting
and ``trk_lb_rack_hold_s0[l]`` is low. A line that a snoop has taken is lost or
snooped from the next cycle, so its bit is low. No RACK can wait for such a
line, because the interconnect snoops a line only after the RACK of the
request that gave it. RACK for an ownership request answered with an error
does not wait.

``ace_lb_ram_rd_valid_s0`` and ``ace_lb_ram_rd_s0`` (``ram_rd_t``) ask for one
line word, visible image or pending image. ``lb_ace_ram_rd_ready_s0`` takes
it. One cycle later ``lb_ace_ram_data_valid_s1`` and ``lb_ace_ram_data_s1``
return the word, merged per byte from the two slots by the ``sel`` bits of
the request cycle. The engine reserves room in its W output FIFO before it
asks.

Line buffer and snoop responder
-------------------------------

The snoop responder captures these in the cycle of an AC handshake and looks
the snoop up against the captured copy in the next cycle.

==============================  ===================================================
signal                          meaning
==============================  ===================================================
``lb_snp_line_addr_q[l]``       line address of line ``l`` (zero when free)
``lb_snp_line_owned_s0``        bit ``l``: owned, closing, or evicting with no
                                WriteBack or Evict taken by the engine, counting a
                                take in this cycle as taken
``lb_snp_line_wb_issued_s0``    bit ``l``: evicting with a WriteBack (not an
                                Evict) taken, in this or an earlier cycle, and no
                                B for it reported in this cycle
``lb_snp_line_dirty_s0``        bit ``l``: dirty image including the commits of
                                this cycle
==============================  ===================================================

``snp_lb_freeze_s0`` is high in the cycle of an AC handshake. In the next
cycle, the lookup cycle, ``lb_trk_commit_ok_q`` is low for every line and no
write request is offered to the engine, so a line that the snoop can take
keeps the state that was captured.

``snp_lb_take_valid_s1`` and ``snp_lb_take_s1`` (``snp_take_t``) report, in
the lookup cycle, a snoop that hit line ``line`` in either class. The line is
locked from the next cycle, so ``lb_trk_commit_ok_q`` is low until
``snp_lb_unlock_s0`` pulses. A WriteBack class hit may meet the B of that
WriteBack in the lookup cycle, and the line then waits in the snooped state
until the unlock. With ``invalidate`` set the hit was on an owned line and the snoop
takes it at this edge. The line becomes lost if it has live writes, including
a piece placed in this cycle, and snooped otherwise. A WriteBack or Evict for
it that waits in the output register is withdrawn in the same cycle. Only one
lock is held at a time.

``snp_lb_ram_rd_valid_s0`` and ``snp_lb_ram_rd_s0`` (``ram_rd_t``) read one
visible-image word. They have priority over the engine's reads, whose
``lb_ace_ram_rd_ready_s0`` is low in such a cycle. ``lb_snp_ram_rd_ready_s0``
takes the request, and ``lb_snp_ram_data_valid_s1`` with
``lb_snp_ram_data_s1`` return the word one cycle later.
``snp_lb_unlock_s0`` pulses once the snoop has both its CR handshake and,
when it moves data, its fourth read.

The responder reports an unsupported snoop type in ``snp_reg_err_q``.

Ingress to read path
--------------------

``ing_rdp_req_valid_q[p]`` and ``ing_rdp_req_q[p]`` (``rd_req_t``) offer the
next decoded read burst of port ``p``, in AR order. The read path cuts it into
line pieces one per cycle and raises ``rdp_ing_req_ready_s0[p]`` in the cycle
it takes the last piece. An error burst (``err`` not OKAY) is taken whole as
one entry.

Read path and line buffer
-------------------------

``lb_rdp_line_held_s0[l]`` is high while line ``l`` is in any state but free,
and ``lb_rdp_line_addr_q[l]`` holds its line address. The read path compares
each port's current piece with all 32 lines. A piece that hits waits.

``rdp_lb_line_close_s0[l]`` is high in every cycle a waiting piece hits line
``l``. From the next cycle the line takes no new piece, and an owned line
closes, so that it is written back once its live writes have retired. The
line stays closed until it is released.

``rdp_lb_wait_q[p]`` (``rd_line_t``) holds the line address of the piece of
port ``p`` that has found its line held and is not yet issued. While it is
valid, the allocation stage places no piece of that address in a new line,
so the read takes its slot before a new write to the same line can start.

Read path and ACE engine
------------------------

``rdp_ace_ar_valid_q`` and ``rdp_ace_ar_q`` (``rd_ar_t``) issue a ReadOnce or
ReadNoSnoop with ARID ``{1, slot}``. ``ace_rdp_ar_ready_s0`` takes it.
``ace_rdp_r_valid_q`` and ``ace_rdp_r_q`` (``rd_beat_t``) pass every R beat of
class 1 to the read path without backpressure. A slot is issued again only
after its previous piece has received every beat and delivered it to the
device.

``rdp_ace_own_hold_s0`` is high when the line address of ``lb_ace_own_q``
matches a slot whose read is open (allocated, last R beat not yet received),
and ``rdp_ace_wr_hold_s0`` does the same for ``lb_ace_wr_q``. The engine
does not take the request while its hold is high. The compare sits here
because 16 slot addresses against the two request registers are cheaper than
a per-line vector.

Register unit
-------------

The register unit drives the active configuration (``reg_all_windows_q``,
``reg_all_port_enable_q``), per-port quiesce
(``reg_ing_quiesce_q``: AW and AR stop), the set of windows whose held lines
must close (``reg_lb_close_windows_q``), drain priority
(``reg_all_drain_q``, to the ACE engine and the line buffer),
ACE limits and eviction settings. It reads ``ing_reg_port_idle_s0`` (no
transaction of the port in the ingress pipeline and no W beat owed),
``trk_reg_port_busy_s0`` (a live entry of the port), ``rdp_reg_port_busy_s0``
(a read of the port being split or open on ACE)
and ``lb_reg_window_busy_s0`` (a held line in a closing window).

Every unit reports errors on a record (``err_event_t``) and, where it can
find more than one event in a cycle, a count (``ERR_INC_W`` bits) registered
with it. The record is valid exactly when the count is not zero, and a
count above one means that records were discarded. The register unit takes
the count of a unit without a count output from the record's ``valid``. The
other fields of a record are defined only while it is valid.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - record
     - count
     - most events a cycle
   * - ``ing_reg_err_q[p]``
     - ``ing_reg_err_count_q[p]``
     - 3
   * - ``trk_reg_err_q``
     - none
     - 1
   * - ``lb_reg_err_q``
     - ``lb_reg_err_count_q``
     - 2
   * - ``ace_reg_err_q``
     - ``ace_reg_err_count_q``
     - 2
   * - ``snp_reg_err_q``
     - none
     - 1
   * - ``rdp_reg_err_q``
     - ``rdp_reg_err_count_q``
     - 2
