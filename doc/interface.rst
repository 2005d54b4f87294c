Interface
=========

The bridge has one clock, one reset, two AXI4 device ports, one ACE subset
master port, an APB4 register port and an interrupt. All ports are sampled
and driven on the rising edge of ``clk``.

Clock and reset
---------------

==========  ===  =============================================================
port        dir  description
==========  ===  =============================================================
``clk``     in   the only clock, 80 MHz nominal
``rst_n``   in   active-low asynchronous reset, released synchronously inside
==========  ===  =============================================================

While ``rst_n`` is low, and for two cycles after it rises while the internal
synchronizer releases, every valid and ready output is low and no transfer
is accepted on any port. The cycle after that is the first ordinary cycle,
and the ready outputs of the device and ACE ports rise one cycle later. An
APB access that is in its access phase in the first ordinary cycle is
decoded and performed in that cycle as in a first access cycle, and
``apb_pready`` is high in the cycle after. Access cycles that fell in reset
therefore add wait states. A reset that asserts during an access ends it
without a response, and if the requester holds the access until reset
ends, it is performed again as above.

The bridge has a single reset domain, and the APB port shares it. A reset
returns every register to its reset value and empties every queue, tracker
entry and line buffer. We assume the ACE interconnect and the cluster are
reset with the bridge, because lines the bridge holds are discarded without a
WriteBack or Evict. For traffic in flight at the reset this means:

* a write that has not had its B is lost and gets no B, and bytes it had
  already committed are lost with their line
* W beats waiting ahead of their AW are discarded
* a read that has not completed gets no further R beats
* a snoop that has not had its CR gets none.

Because both port enables and every window reset to disabled, an access in
the first cycle after reset is answered as an access to a disabled port.
An APB access whose first access cycle is that cycle works normally.

Device ports
------------

The two device ports are AXI4 slaves with 64-bit data, 32-bit addresses and
4-bit IDs. Every signal is a packed array indexed by port (``dev_awvalid[p]``
and so on). QoS, region and user signals are not present. ``cache``, ``prot``
and ``lock`` are accepted and ignored, so an exclusive access is an ordinary
access answered OKAY.

.. list-table::
   :header-rows: 1
   :widths: 40 10 20 30

   * - port (per device port)
     - dir
     - width
     - description
   * - ``dev_awvalid``, ``dev_awready``
     - in, out
     - 1
     - write address handshake
   * - ``dev_awid``, ``dev_awaddr``, ``dev_awlen``, ``dev_awsize``,
       ``dev_awburst``, ``dev_awlock``, ``dev_awcache``, ``dev_awprot``
     - in
     - 4, 32, 8, 3, 2, 1, 4, 3
     - write address
   * - ``dev_wvalid``, ``dev_wready``
     - in, out
     - 1
     - write data handshake
   * - ``dev_wdata``, ``dev_wstrb``, ``dev_wlast``
     - in
     - 64, 8, 1
     - write data
   * - ``dev_bvalid``, ``dev_bready``
     - out, in
     - 1
     - write response handshake
   * - ``dev_bid``, ``dev_bresp``
     - out
     - 4, 2
     - write response
   * - ``dev_arvalid``, ``dev_arready``
     - in, out
     - 1
     - read address handshake
   * - ``dev_arid``, ``dev_araddr``, ``dev_arlen``, ``dev_arsize``,
       ``dev_arburst``, ``dev_arlock``, ``dev_arcache``, ``dev_arprot``
     - in
     - 4, 32, 8, 3, 2, 1, 4, 3
     - read address
   * - ``dev_rvalid``, ``dev_rready``
     - out, in
     - 1
     - read data handshake
   * - ``dev_rid``, ``dev_rdata``, ``dev_rresp``, ``dev_rlast``
     - out
     - 4, 64, 2, 1
     - read data

Write behaviour
~~~~~~~~~~~~~~~

**Terms.** A line is 64 aligned bytes. A piece is a run of consecutive beats
of one burst that fall in one line, so a burst is cut at line boundaries and
a WRAP burst over two lines can have three pieces. The span of a piece is the
byte range from its first to its last addressed byte. A write is one burst,
and the burst is the unit of ordering. Writes of one port are ordered when
either is strict or both carry the same AXI ID, and the writes ordered with
each other form a stream. Strict and relaxed come from the window the burst
decodes to. A piece commits when its bytes join the line's visible image,
which CPU agents see from then on.

**Decode.** The AW is decoded against the active window table. The first
check that fails sets the response:

.. list-table::
   :header-rows: 1
   :widths: 45 15 10

   * - check, in order
     - BRESP
     - code
   * - the port is disabled (``PORT_ENABLE`` active bit low)
     - SLVERR
     - 3
   * - FIXED or reserved burst type, ``awsize`` above 3, WRAP length other
       than 2, 4, 8 or 16, or a WRAP address not aligned to ``awsize``
     - SLVERR
     - 2
   * - the start address hits no enabled window, the window does not list
       the port, or the last byte of the burst lies outside that window
     - DECERR
     - 1

A burst that fails decode is an error burst. It has no side effect on memory
or on any line, its W beats are consumed and discarded, and the error is
logged.

**Acceptance.** A port takes an AW only while all of the following hold:

* the port is not stopped
* the W beats it is still owed for accepted bursts, plus the new burst's
  AWLEN+1, come to 16 or fewer, or it is owed nothing
* it has a free B entry
* it has fewer than ``NC_BURSTS_MAX`` non-coherent bursts in flight
* no burst is held in its decode stage.

Error bursts and bursts to a disabled port count toward the 16 and take a B
entry like any other burst.

**B entries.** Each port has ``BQ_DEPTH`` B entries and reserves one at every
AW handshake. The entry is freed by the handshake of that burst's B.
``BQ_DEPTH`` is the number of write trackers plus 8, which is 40 at full
size. That gives an entry to every burst a port can hold in the trackers and
in its ingress stages, so that with ``bready`` high the entries do not limit
the full-line throughput pattern. While every entry of a port is reserved,
``awready`` of that port is low.

**Non-coherent admission.** Each port has at most ``NC_BURSTS_MAX``
non-coherent bursts in flight, and ``NC_BURSTS_MAX`` is 2. A non-coherent
burst is in flight from its AW handshake until one cycle after the last of
its pieces has committed or been dropped. The window of a burst is known
only after its AW handshake, so a port that has ``NC_BURSTS_MAX``
non-coherent bursts in flight takes no AW of either kind. A burst in the
decode stage therefore never waits for the limit.

**W beats.** The beat count of every burst is AWLEN+1, taken from the AW and
never from WLAST. W beats that arrive before their AW wait in a per-port
buffer of 16 beats. ``wready`` is low while that buffer is full. W beats
of one port are matched to its bursts in AW order. A narrow beat writes only
the byte lanes its address selects, and strobes on other lanes are ignored.
A beat with no strobe set is legal and writes nothing.

**WLAST.** A WLAST on any beat other than beat AWLEN+1, or a beat AWLEN+1
without WLAST, is a protocol error (code 4). The burst keeps its beat count,
its data are written as received and it answers SLVERR. A WLAST on a beat of
an earlier burst does not end that burst, and the next burst starts on the
beat after beat AWLEN+1.

**Commit order.** A piece commits only after all pieces of the older bursts
of its stream have committed. The order in which the pieces of one burst
commit is free, and bursts of different streams commit in any order. The
bridge commits the coherent pieces of one burst in the order they are
placed, which is burst order, so a coherent piece also waits for the pieces
of its burst placed before it. The non-coherent pieces of one burst never
wait for each other.

**B responses.**

* One B per burst. Each port returns its B responses in the order it
  accepted the AWs, whatever their IDs.
* A burst's B is sent only after every one of its pieces has committed or
  been dropped. An error burst's B is sent only after all of its AWLEN+1 W
  beats have been taken.
* BRESP is OKAY when every piece committed and WLAST was correct. It is
  SLVERR when any piece was dropped, for a WLAST error, for a burst error and
  for a disabled port, and DECERR for a decode error. A burst with a dropped
  piece answers SLVERR even when it also had another error.
* ``bvalid`` holds until ``bready``. While B responses wait for the device,
  the port keeps accepting W beats and AWs as long as it has free B
  entries.
* A commit never waits on a device port. A device that holds ``bready`` low
  stops only the AW acceptance of its own port, and only once every B entry
  of the port is reserved. Commits, RACK, snoop responses, reads of both
  ports and writes of the other port go on as usual.

**Drop.** A piece is dropped when the ReadUnique or MakeUnique of its line
gets an error response, which drops all live pieces in that line, or when its
own WriteNoSnoop gets an error response. A dropped piece never becomes
visible. The pieces of younger bursts ordered behind it are dropped too,
directly or through other dropped pieces, until software clears the marks
(see Sticky drop). Pieces of its own burst that committed stay visible, and
whether one that has not yet committed commits or is dropped is free. The
bridge drops the coherent pieces placed after it and the pieces placed after
the stream is marked (see Sticky drop), and lets the other non-coherent
pieces go on. The burst answers SLVERR, and the drop sets
``IRQ_STATUS.DROP``.

**Sticky drop.** Every dropped piece also marks its stream on its port. A
strict write marks the whole port and any other write its AXI ID. A strict
write dropped behind a relaxed one therefore marks the whole port. Every
piece of a marked stream that is placed later is dropped, and each is logged
with code 13. A strict write on a port with any marked ID is dropped too. A
mark is set before the B of the dropped burst, so a flag written behind lost
data is dropped whether it was accepted before or after that B. The marks
stay until software writes 1 to the port's ``DROP_STICKY`` bit, which clears
every mark of that port. A piece placed in the cycle the clear takes effect
may or may not be dropped. Whether a piece placed after the clear is dropped
is free when its burst was accepted before the clear. Software therefore
clears ``DROP_STICKY`` only once the device has stopped writing the marked
streams and the port is quiesced and reads ``PORT_DRAINED``.

**Non-coherent windows.** Every piece of a burst to a non-coherent window is
written to memory with its own WriteNoSnoop, carrying the strobes of its
written bytes, and commits at the OKAY response. A piece issues its
WriteNoSnoop once its data are complete and all pieces of the older bursts
of its stream have committed. The pieces of one burst do not wait for each
other, so they can be outstanding on ACE together and reach memory in any
order. They never share a byte. A WriteNoSnoop piece commits only at its B,
so no WriteNoSnoop of a burst is issued before every WriteNoSnoop of the
older bursts of its stream has had its B. Two non-coherent bursts of one
stream therefore never overlap on the ACE port, and they reach memory in
stream order.

**Coherent line release.** An owned line is written back with WriteBack, or
released with Evict when it is clean and nothing was written, once it is
closed and its last live write has committed or been dropped. A line whose
64 bytes have all been written and committed requests its WriteBack at
once, with one exception. If a coherent write that a port offers for
placement hits that line when the line's last write commits (typically its
bytes overlapped a write that had not yet committed) and the line is not
closed, the write is placed in the line after the commit, and the line is
not written back or requested again in between. Only the one piece each
port offers at a time holds a line this way. A write that first reaches
placement in the cycle of that commit may or may not hold the line. A line
closes when:

* it has had no placement and no commit for ``EVICT.IDLE_CYCLES`` cycles
* fewer lines than ``EVICT.LOW_WATER`` are free, closing or evicting
* a read waits on it
* a non-coherent write to the same address waits for it
* an apply closes its window, and no coherent write offered for placement
  hits the line (see Reconfiguration).

A closed line takes no new write and is never held back for a waiting one.
The waiting write is placed after the line's WriteBack or Evict has had its
B, and the line is requested again.

Read behaviour
~~~~~~~~~~~~~~

* The AR is decoded with the same checks and codes as the AW. An error burst
  returns ARLEN+1 beats with the error in RRESP, zero data and RLAST on the
  last beat, without a bus read, after every older burst of its ID on that
  port has completed.
* A read burst is cut into line pieces like a write, for INCR and WRAP,
  narrow and unaligned bursts. A coherent piece is read with ReadOnce and a
  non-coherent piece with ReadNoSnoop. Each piece needs one of 16 reorder
  slots shared by both ports, and the ACE read outstanding limit
  (``LIMITS.READ``) applies. A port holds at most 12 slots (three quarters
  of the slots at reduced sizes), so the other port always finds one. A slot
  is freed when the last device beat of its piece is loaded into the port's
  R output register, before the handshake of that beat.
* The ACE read of a piece carries the address of its first beat, its beat
  count as ARLEN and the device ARSIZE, so each ACE beat is one device beat.
  A WRAP burst that lies in one line is read as a WRAP burst, and every other
  piece as an INCR burst. Only the byte lanes of each beat are used.
* A piece whose line the bridge holds waits until the line is released. This
  covers every line in use, coherent or non-coherent (a write is placed in
  it, it is being acquired, it is owned or it is being written back). From
  the cycle after a read finds its line held, no new write piece is placed
  in that line or in a new line of the same address until the read has been
  issued, and the line is written back once the writes already in it have
  committed. A read therefore returns every write whose B the device had
  received before it issued the AR.
* Reads of one line may be outstanding together. An ownership request,
  WriteBack, Evict or WriteNoSnoop of a line is not issued while a read of
  that line is outstanding on ACE (from its AR until its last R beat).
* Per port, bursts of one ID return in AR order. Bursts of different IDs may
  interleave at piece boundaries and never inside a piece. An error burst
  counts as one piece.
* A beat carries the 8-byte half of its 16-byte word that its address
  selects, so narrow data sit on the byte lanes AXI assigns them. RRESP
  carries the ACE RRESP[1:0] of the ACE beat that returned the beat, so two
  beats in one 16-byte word can carry different responses. RLAST is set
  on beat ARLEN+1 of the burst.
* ``ace_rready`` never depends on a device ``rready``. A device that holds
  ``rready`` low only stops its own port.
* A ReadOnce that hits no held line adds at most 6 cycles to the
  interconnect latency. The gain is measured as the cycle of the first
  device ``rvalid`` minus the device AR handshake, less the first ACE R
  handshake minus the ACE AR handshake. When both ports present a read to
  the read path in the same cycle, one of them is issued a cycle later and
  gains 7 cycles.

ACE subset port
---------------

The coherent port is a master on a subset of ACE with 128-bit data, 32-bit
addresses and 6-bit IDs. The line size is 64 bytes. Signals not listed below
(user, QoS, region, ``awunique``) are not present.

.. list-table::
   :header-rows: 1
   :widths: 22 6 6 66

   * - port
     - dir
     - width
     - description
   * - ``ace_arvalid``, ``ace_arready``
     - out, in
     - 1
     - read address handshake
   * - ``ace_arid``
     - out
     - 6
     - bit 5 is the class bit, see the ID table
   * - ``ace_araddr``
     - out
     - 32
     - line address for ownership requests, piece address for reads
   * - ``ace_arlen``, ``ace_arsize``, ``ace_arburst``
     - out
     - 8, 3, 2
     - see the transaction table
   * - ``ace_arlock``
     - out
     - 1
     - always 0
   * - ``ace_arcache``, ``ace_arprot``
     - out
     - 4, 3
     - see the transaction table, ``ace_arprot`` is always 3'b000
   * - ``ace_arsnoop``, ``ace_ardomain``
     - out
     - 4, 2
     - see the transaction table
   * - ``ace_arbar``
     - out
     - 2
     - always 0, no barriers are issued
   * - ``ace_rvalid``, ``ace_rready``
     - in, out
     - 1
     - read data handshake, ``ace_rready`` is high in every cycle from the
       second ordinary cycle after reset
   * - ``ace_rid``, ``ace_rdata``, ``ace_rlast``
     - in
     - 6, 128, 1
     - read data, routed on the class bit of ``ace_rid``
   * - ``ace_rresp``
     - in
     - 4
     - [1:0] response, [2] PassDirty, [3] IsShared
   * - ``ace_rack``
     - out
     - 1
     - read acknowledge, one pulse per read transaction
   * - ``ace_awvalid``, ``ace_awready``
     - out, in
     - 1
     - write address handshake
   * - ``ace_awid``, ``ace_awaddr``
     - out
     - 6, 32
     - ``{0, line index}`` and the line address
   * - ``ace_awlen``, ``ace_awsize``, ``ace_awburst``
     - out
     - 8, 3, 2
     - always 3, 4 and INCR (4 beats of 16 bytes)
   * - ``ace_awlock``, ``ace_awbar``
     - out
     - 1, 2
     - always 0
   * - ``ace_awcache``, ``ace_awprot``
     - out
     - 4, 3
     - see the transaction table, ``ace_awprot`` is always 3'b000
   * - ``ace_awsnoop``, ``ace_awdomain``
     - out
     - 3, 2
     - see the transaction table
   * - ``ace_wvalid``, ``ace_wready``
     - out, in
     - 1
     - write data handshake. The beats of a write never come before its
       ``ace_awvalid``, but they do not wait for its AW handshake. W bursts
       are in AW order.
   * - ``ace_wdata``, ``ace_wstrb``, ``ace_wlast``
     - out
     - 128, 16, 1
     - write data, WLAST on the fourth beat
   * - ``ace_bvalid``, ``ace_bready``
     - in, out
     - 1
     - write response handshake, ``ace_bready`` is high in every cycle from
       the second ordinary cycle after reset
   * - ``ace_bid``, ``ace_bresp``
     - in
     - 6, 2
     - write response
   * - ``ace_wack``
     - out
     - 1
     - write acknowledge, one pulse in the cycle after each B handshake
   * - ``ace_acvalid``, ``ace_acready``
     - in, out
     - 1
     - snoop address handshake
   * - ``ace_acaddr``, ``ace_acsnoop``
     - in
     - 32, 4
     - snoop address and type
   * - ``ace_acprot``
     - in
     - 3
     - ignored
   * - ``ace_crvalid``, ``ace_crready``
     - out, in
     - 1
     - snoop response handshake
   * - ``ace_crresp``
     - out
     - 5
     - [0] DataTransfer, [1] Error (always 0), [2] PassDirty, [3] IsShared,
       [4] WasUnique
   * - ``ace_cdvalid``, ``ace_cdready``
     - out, in
     - 1
     - snoop data handshake
   * - ``ace_cddata``, ``ace_cdlast``
     - out
     - 128, 1
     - snoop data, CDLAST on the fourth beat

Transactions
~~~~~~~~~~~~

The bridge issues seven transaction types and no others.

.. list-table::
   :header-rows: 1
   :widths: 16 6 9 9 9 7 7 8 29

   * - transaction
     - chan
     - SNOOP
     - DOMAIN
     - CACHE
     - LEN
     - SIZE
     - BURST
     - used for
   * - ReadUnique
     - AR
     - 4'b0111
     - 2'b01
     - 4'b1111
     - 3
     - 4
     - INCR
     - ownership of a coherent line
   * - MakeUnique
     - AR
     - 4'b1100
     - 2'b01
     - 4'b1111
     - 3
     - 4
     - INCR
     - ownership of a line the bridge will write whole
   * - ReadOnce
     - AR
     - 4'b0000
     - 2'b01
     - 4'b1111
     - piece
     - piece
     - piece
     - device read, coherent window
   * - ReadNoSnoop
     - AR
     - 4'b0000
     - 2'b00
     - 4'b0011
     - piece
     - piece
     - piece
     - device read, non-coherent window
   * - WriteBack
     - AW
     - 3'b011
     - 2'b01
     - 4'b1111
     - 3
     - 4
     - INCR
     - dirty owned line, all 64 strobes set
   * - Evict
     - AW
     - 3'b100
     - 2'b01
     - 4'b1111
     - 3
     - 4
     - INCR
     - clean owned line released, no W beats
   * - WriteNoSnoop
     - AW
     - 3'b000
     - 2'b00
     - 4'b0011
     - 3
     - 4
     - INCR
     - non-coherent line, strobes of its written bytes

Ownership requests and line writes address the whole line. For a read,
``ace_araddr`` is the address of the piece's first beat, ``ace_arsize`` is the
device ``arsize`` and ``ace_arlen`` is the piece's beat count minus one.
``ace_arburst`` is WRAP when the whole device WRAP burst lies inside one line,
else INCR.

IDs
~~~

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - ID bits
     - transactions
     - at most outstanding
   * - ``{0, line}``
     - ReadUnique, MakeUnique on AR. WriteBack, Evict, WriteNoSnoop on AW
     - one per line on the two channels together
   * - ``{1, 0, slot}``
     - ReadOnce, ReadNoSnoop on AR
     - one per reorder slot

R beats are routed on ``ace_rid[5]``. A line's ownership request stays open
until its RACK and its write transaction until its B, and neither is issued
while the other is open. The number of outstanding transactions of each kind
is limited by the ``LIMITS`` register (``OWN`` for ReadUnique and MakeUnique,
``READ`` for ReadOnce and ReadNoSnoop, ``WRITE`` for every AW). A read counts
from its AR until its RACK, a write from its AW until its B. A lowered limit
stops new requests of its kind until the count falls below it.

R, RACK and WACK
~~~~~~~~~~~~~~~~

* The bridge counts R beats by ARLEN and never by RLAST. A ReadUnique,
  ReadOnce or ReadNoSnoop ends with beat ARLEN+1. A MakeUnique ends with its
  single response beat, whose data are ignored.
* An RLAST on the wrong beat is logged (code 8) and changes nothing else. An R
  or B beat whose ID has nothing outstanding is taken, ignored and logged
  (code 9). Each such beat is one event.
* RACK is one pulse per read transaction, issued in the order the
  transactions' last beats were received, at the earliest two cycles after
  the handshake of the last beat. An R beat with an unknown ID gets no RACK.
* RACK for a ReadUnique or MakeUnique waits while any piece of the line that
  was ready (not dropped, data complete, and every piece it waits for under
  the commit order committed, which for a coherent piece includes the pieces
  of its burst placed before it) in the first cycle the line read as owned
  has not yet committed. Later RACKs queue behind it. An ownership request
  answered with an error does not wait.
* ``RACK_BOUND`` is 48 cycles. The RACK of a ReadUnique or MakeUnique is
  issued at most ``RACK_BOUND`` cycles after the handshake of its last R
  beat when no AC handshake takes place in that interval. The bound holds
  whatever the device ports do, including ``bready``, ``rready`` or
  ``wvalid`` held low.
* WACK is one pulse in the cycle after each B handshake.
* A ReadUnique or MakeUnique error ends that line's ownership request and
  drops its writes (code 5). A ReadOnce or ReadNoSnoop error is passed to
  the device in RRESP (code 7). A WriteNoSnoop error drops its write and a
  WriteBack error loses the line's data. Both are logged with code 6.

Snoop channel
~~~~~~~~~~~~~

A snoop is looked up against the bridge's line state as it stands in the
cycle of the AC handshake. A line whose ownership response completes after
the handshake is not held. A write that commits in the handshake cycle is
ordered before the snoop, so the CD data contain it and PassDirty counts it.
From the next cycle no write commits into the line until its snoop data have
been read out and its CR handshake has taken place.

``ace_crvalid`` rises exactly 2 cycles after the AC handshake, within the
bound of 4 cycles. It never waits on a commit, an ownership request, the AR,
R, AW, W or B channels, or CD progress. The bridge handles one snoop at a
time. ``ace_acready`` is low from the cycle after the AC handshake until the
cycle after both the CR handshake and the last CD handshake of that snoop,
so CR responses and CD data follow AC order.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - line state at lookup
     - snoop type
     - response
   * - not held, ownership requested, non-coherent, or an Evict issued
     - any
     - CRRESP 0, no data
   * - owned, dirty image
     - ReadOnce
     - DataTransfer, IsShared, WasUnique. Line kept
   * - owned, clean image
     - ReadOnce
     - IsShared, WasUnique, no data. Line kept
   * - owned, dirty image
     - ReadShared, ReadClean, ReadNotSharedDirty, ReadUnique, CleanShared,
       CleanInvalid
     - DataTransfer, PassDirty, WasUnique. Line invalidated
   * - owned, clean image
     - same
     - WasUnique, no data. Line invalidated
   * - owned
     - MakeInvalid
     - WasUnique, no data. Line invalidated, dirty data discarded
   * - WriteBack issued, B not yet received
     - any supported type
     - DataTransfer, IsShared, WasUnique, with the data being written back.
       The line stays until the B
   * - any
     - DVM or reserved type
     - CRRESP 0, no data, logged (code 10)

"Owned" includes a line that holds uncommitted writes and a line whose
eviction is requested but whose WriteBack or Evict has not yet been taken
for issue. An invalidating snoop cancels such an eviction, no AW is sent for
it, and the line answers as owned. A ReadOnce snoop is answered as for an
owned line and the eviction goes ahead. A WriteBack counts as issued from
the cycle in which the bridge commits to raising ``ace_awvalid`` for it,
which is one cycle before AWVALID rises. A snoop handshake in that same
cycle meets an issued WriteBack. A snoop handshake in the cycle of the
WriteBack's B handshake still meets the issued WriteBack, and one in the next
cycle finds the line not held. The image is dirty when the fill had PassDirty or any write has
committed since the fill.

The WriteBack row follows the rule for a snoop that meets a WriteBack or
WriteClean in progress, in the AMBA AXI and ACE Protocol Specification,
section C5.2.3. From AWVALID until the B handshake of a WriteBack, a snoop
to the same line is answered with IsShared set and PassDirty clear, because
the duty to update memory stays with the WriteBack. The interconnect's side
of this is listed under the interconnect assumptions below.

A line that loses ownership while it holds uncommitted writes keeps them
pending and requests the line again with ReadUnique once its snoop data have
been read out and its CR handshake has taken place. Its committed bytes are
not re-applied, since they went out with the snoop. The younger writes of
its streams keep waiting behind it.

CD data are four beats in wrap order, starting with the 16-byte word of
``ace_acaddr``. CD beats may come before the CR handshake.

Interconnect assumptions
~~~~~~~~~~~~~~~~~~~~~~~~

* Coherent windows are Inner Shareable and lie in a single address space,
  so ``ace_acprot`` is not compared. No CPU agent caches a non-coherent
  window.
* The interconnect does not snoop a line between the R response of an
  ownership request and its RACK, and it completes a WriteBack without
  waiting for a snoop response from the bridge.
* An invalidating request (ReadUnique, CleanInvalid, MakeInvalid) whose
  snoop meets an issued WriteBack is completed to its master only after
  that WriteBack's B, so the WriteBack cannot overwrite a store of the new
  owner, even when AWREADY holds the WriteBack back past the snoop.
* Every AR, AW and snoop completes in finite time, and ``ace_crready`` and
  ``ace_cdready`` are asserted in finite time.
* The performance figures assume a 40-cycle ownership latency (AR handshake
  to first R beat) and ``ace_awready``, ``ace_wready`` and ``ace_arready``
  high at full rate.

Registers
---------

The APB4 port has a 12-bit address and 32-bit data. Every access has exactly
one wait state, so it takes three cycles: the setup cycle, a first access
cycle with ``apb_pready`` low and a second access cycle with ``apb_pready``
high. The address is decoded and a write is performed in the first access
cycle, and a read returns the register value of that cycle. Where this
document speaks of the cycle of a register write or read, it means its first
access cycle. ``apb_pready``, ``apb_prdata`` and ``apb_pslverr`` are driven
from flops, with no logic path from any APB input. ``apb_pready`` is high for
one cycle per access and never in the cycle after it, so the next setup cycle
may follow at once. ``apb_pslverr`` is high only together with
``apb_pready``. ``apb_pstrb`` selects the bytes written. ``apb_pprot`` is
ignored. An access to an offset that is not listed returns zero and
``apb_pslverr``. A read of ``CTRL`` or ``ERR_CLEAR`` returns zero without
``apb_pslverr``. A write to a read-only register, or to a bit that is not
listed, changes nothing and is not refused.

==================  ===  =====  ==============================================
port                dir  width  description
==================  ===  =====  ==============================================
``apb_psel``        in   1      select
``apb_penable``     in   1      access phase
``apb_pwrite``      in   1      write access
``apb_paddr``       in   12     byte offset
``apb_pwdata``      in   32     write data
``apb_pstrb``       in   4      byte strobes of a write
``apb_pprot``       in   3      ignored
``apb_pready``      out  1      high in the second access cycle, from a flop
``apb_prdata``      out  32     read data, from a flop
``apb_pslverr``     out  1      unlisted offset, or a refused write, from a
                                flop and only with ``apb_pready``
``irq``             out  1      interrupt, active high, from a flop
==================  ===  =====  ==============================================

Some ranges and offsets depend on the sizes the bridge is built with. In the
register table, L is the number of line buffers, S the number of read reorder
slots and N the number of windows, 4 each at the reduced sizes.

=============  ==================  ======  =======================================
offset         name                access  fields
=============  ==================  ======  =======================================
0x000          ``ID``              RO      0x48420100
0x004          ``CTRL``            WO      [0] ``APPLY``: start an apply
0x008          ``STATUS``          RO      [0] ``APPLY_BUSY``, [1] ``APPLY_REJECTED``,
                                           [2] ``APPLY_ABORTED``, [5:4]
                                           ``PORT_STOPPED``, [9:8] ``PORT_DRAINED``,
                                           [23:16] ``EPOCH``
0x00C          ``PORT_ENABLE``     RW      [1:0] shadow enables, [17:16] active
                                           enables (RO)
0x010          ``QUIESCE``         RW      [1:0] quiesce command per port
0x014          ``DROP_STICKY``     W1C     [1:0] stream drop in force per port
0x018          ``DRAIN_TIMEOUT``   RW      [15:0] drain timeout in cycles, reset 1024
0x020          ``LIMITS``          RW      [5:0] ``OWN`` (1 to L, reset L, L is 32
                                           at full size), [13:8] ``READ`` (1 to S,
                                           reset S, S is 16 at full size), [21:16]
                                           ``WRITE`` (1 to L, reset L)
0x024          ``EVICT``           RW      [15:0] ``IDLE_CYCLES`` (reset 64, 0 never),
                                           [21:16] ``LOW_WATER`` (1 to L, reset 4)
0x030          ``ERR_INFO``        RO      [0] ``VALID``, [7:4] ``CODE``, [8] ``PORT``,
                                           [15:12] ``ID``, [16] ``OVERFLOW``
0x034          ``ERR_ADDR``        RO      address of the first logged error
0x038          ``ERR_COUNT``       RO      [15:0] errors since the last clear,
                                           saturating
0x03C          ``ERR_CLEAR``       WO      [0] clears ``ERR_INFO`` (with
                                           ``OVERFLOW``), ``ERR_ADDR`` and
                                           ``ERR_COUNT``
0x040          ``IRQ_STATUS``      W1C     [0] ``ERROR``, [1] ``APPLY_DONE``,
                                           [2] ``DROP``, [3] ``FATAL``
0x044          ``IRQ_ENABLE``      RW      same bits as ``IRQ_STATUS``, reset 0
0x100 + 16*i   ``WIN_BASE[i]``     RW      [31:12] first page of shadow window i
0x104 + 16*i   ``WIN_LIMIT[i]``    RW      [31:12] last page of shadow window i,
                                           inclusive
0x108 + 16*i   ``WIN_ATTR[i]``     RW      [0] ``ENABLE``, [1] ``COHERENT``,
                                           [2] ``STRICT``, [5:4] ``PORT_MASK``
0x200 + 16*i   active copies       RO      same layout as 0x100 to 0x108
=============  ==================  ======  =======================================

The window registers exist for i below N (16 at full size). The offsets of other windows are
not listed, so an access to them returns zero and ``apb_pslverr``.

``LIMITS`` fields and ``LOW_WATER`` are clamped to their range when
written: 0 becomes 1 and a value above the maximum becomes the maximum. A
``LOW_WATER`` of at least one guarantees that a write to a new line always
finds a line buffer, because an owned partial line is closed whenever no line
is free, closing or evicting. Fields without a reset value in the table
reset to zero. Every window and both port enables therefore start disabled,
and until an apply has loaded a configuration every device access is
answered as an access to a disabled port.

``IRQ_STATUS.ERROR`` is set by every logged event, ``APPLY_DONE`` by every
apply (see Apply), ``DROP`` by an event with code 5, 6 or 13 and ``FATAL`` by
code 15. A cause in the cycle of a write of 1 to clear its bit leaves the bit
set. ``irq`` is high while any ``IRQ_STATUS`` bit is set together with its
``IRQ_ENABLE`` bit.

Writes to ``WIN_*`` shadow registers and to the shadow ``PORT_ENABLE`` bits
while ``APPLY_BUSY`` is set are refused with ``apb_pslverr`` and change
nothing. A write of ``APPLY`` while ``APPLY_BUSY`` is set is refused the same
way.

Error codes in ``ERR_INFO.CODE``:

====  ======================================================================
code  case
====  ======================================================================
1     decode error: no window, window disabled, port not in the mask or the
      burst leaves the window
2     burst error: FIXED burst, reserved burst type, size wider than the
      data bus, an illegal WRAP length or an unaligned WRAP address
3     access to a disabled port
4     WLAST on the wrong beat
5     ReadUnique or MakeUnique error response
6     WriteBack or WriteNoSnoop error response
7     ReadOnce or ReadNoSnoop error response
8     RLAST on the wrong beat
9     R or B with an ID that has nothing outstanding
10    unsupported snoop type
11    apply rejected for overlapping enabled windows
12    drain timeout
13    write dropped by a stream drop
15    illegal state encoding
====  ======================================================================

Codes 1 to 4 count one event per burst, code 5 one per ownership request,
code 6 one per B response, codes 7 and 8 one per R beat, code 9 one per R
beat or B response, code 10 one per snoop, codes 11 and 12 one per apply and
code 13 one per piece. Code 15 counts once for each unit that finds an
illegal state.

The record of an event holds the following. Fields shown as 0 read as zero.

========  ==============================  ==========================================
code      ``ERR_INFO.PORT`` and ``ID``    ``ERR_ADDR``
========  ==============================  ==========================================
1 to 4    port and AXI ID of the burst    start address of the burst
5, 6      0                               address of the line
7         port and AXI ID of the read     address of the device beat
8, 9      0                               ACE ID of the beat or response
10        0                               ``ace_acaddr`` of the snoop
11, 12    0                               0
13        port and AXI ID of the write    address of the first byte of the piece
15        not specified                   not specified
========  ==============================  ==========================================

An error response to an Evict is logged with code 6 like a WriteBack error
and sets the same interrupt bits, although no data are lost because the
line was clean.

Register behaviour
~~~~~~~~~~~~~~~~~~

* The error log keeps the first event after a clear in ``ERR_INFO`` and
  ``ERR_ADDR`` and counts every event. When two units report in one cycle,
  either may be kept and both are counted. Every logged event sets
  ``IRQ_STATUS.ERROR``. Code 15 also sets ``FATAL``, and the unit that found
  the illegal state stops until reset.
* ``ERR_COUNT`` is exact. Every error event in the table below adds exactly
  one, also when several units report in the same cycle and when the record
  of the event cannot be kept, until the count saturates at 0xFFFF. An event
  counts once in the cycle it reaches the log, which may be a few cycles
  after the bus cycle that caused it. An event that reaches the log in the
  cycle of an ``ERR_CLEAR`` write is counted after the clear.
* An error found on a device request (codes 1 to 4) is logged no earlier
  than the request's AW or AR handshake and no later than the first cycle
  its B is presented on ``bvalid`` (for a write) or its first R beat is
  presented on ``rvalid`` (for a read). Where in that window it is logged
  is not specified, so the event of an error burst can follow events
  caused later.
* An error burst is logged once, with its own code. A WLAST on a wrong beat
  of its discarded W data is not logged.
* Each unit passes at most one event record (code, port, ID, address) to the
  log per cycle. When a unit finds more than one event in a cycle, it keeps
  one record, discards the others, counts them all and sets
  ``ERR_INFO.OVERFLOW``. ``OVERFLOW`` therefore means that ``ERR_INFO`` and
  ``ERR_ADDR`` may not hold the first event since the clear. It stays set
  until ``ERR_CLEAR``. While ``OVERFLOW`` is clear, ``ERR_INFO`` holds the
  first event since the clear, or one of the first events when several
  units reported in that cycle.
* ``LIMITS``, ``EVICT``, ``DRAIN_TIMEOUT`` and ``QUIESCE`` are not staged and
  act from the cycle after the write.
* ``QUIESCE[p]`` stops AW and AR acceptance on port ``p`` while it is set,
  as an apply does, without changing the configuration.
  ``STATUS.PORT_STOPPED[p]`` is high while the port is stopped for either
  reason. ``PORT_DRAINED[p]`` is high while it is stopped, holds no AW or AR
  in the ingress, is owed no W beat, and every write of the port has
  committed or been dropped and every read has its last ACE beat. B
  responses and R beats may still wait for the device.
* ``APPLY_REJECTED`` and ``APPLY_ABORTED`` give the outcome of the last apply
  and clear when the next ``APPLY`` is accepted.
* ``DROP_STICKY[p]`` reads 1 while any stream of port ``p`` is marked.

Apply
~~~~~

Software writes the shadow windows and port enables, then writes ``APPLY``.
Counting the first access cycle of that write as cycle 0, so that
``apb_pready`` is high in cycle 1:

1. ``APPLY_BUSY`` reads 1 from cycle 1. If two enabled shadow windows overlap,
   the apply is rejected (code 11) in cycle 2. ``APPLY_BUSY`` then clears in
   cycle 3 with ``APPLY_REJECTED`` set, and nothing else happens. Two enabled
   windows overlap when each one's first page is at or below the other's last
   page, as written. A window whose last page is below its first matches no
   address but can still cause a reject.
2. The affected ports are the ports in the old or new ``PORT_MASK`` of every
   window whose shadow differs from its active copy, plus every port whose
   enable changes. They take no AW or AR from cycle 3. W beats of accepted
   bursts keep flowing, and W beats ahead of their AW stay buffered.
3. The bridge drains from cycle 3. Every write of an affected port commits or
   is dropped, every read of an affected port receives its last ACE beat, and
   every held line of a window whose enable, range or coherent bit changes is
   written back (WriteBack or Evict with its B). Those lines close once no
   affected port holds an AW or AR in the ingress or owes a W beat, or after
   64 drain cycles, whichever comes first. A line that a coherent write
   offered for placement hits (for example because its bytes overlap a write
   that has not yet committed) is not closed by the drain until that write
   has been placed. The drain waits for that write in any case, and closing
   the line first would cost a WriteBack and a second ownership request. Any
   other close reason still closes the line at once. From cycle 3 until the
   switch or the abort, a waiting WriteNoSnoop is issued on AW ahead of any
   WriteBack or Evict that has not yet been chosen for AW, and W bursts keep
   AW order.
4. When the drain has been complete for two cycles in a row, the active copy
   takes the shadow copy and ``EPOCH`` increments in one cycle. The affected
   ports take AW and AR again from the second cycle after that.

Every apply ends in a switch, an abort or a reject. The switch loads the
active copy and ``EPOCH`` at the end of its cycle, so ``EPOCH``, the active
windows and the active port enables read their new values from the cycle
after the switch. ``IRQ_STATUS.APPLY_DONE`` is set two cycles after the
cycle of the switch, abort or reject, and ``irq`` is high from that cycle
when the bit is enabled. ``APPLY_BUSY`` reads 0 by then.

Ports outside the affected set never stop. A burst on such a port is decoded
one cycle after its handshake, so one accepted in the cycle before the
switch may be decoded against the new table. Both tables give it the same
window and attributes, because no window that lists the port changes.

``DRAIN_TIMEOUT`` is not staged, and a write to it during an apply takes
effect for the running drain. Drain cycles are counted from 1 in cycle 3.
Unless the apply switches in it, the first drain cycle whose number is at
least ``DRAIN_TIMEOUT`` (drain cycle 1 for a value of 0) aborts the apply
(code 12, ``APPLY_ABORTED``). The old configuration stays active and the
ports resume. The close of step 3 takes effect at the end of drain cycle 1 at
the earliest, also when no window changes, and the drain counts as complete
only after it. The earliest switch is therefore in drain cycle 3, and a
``DRAIN_TIMEOUT`` below 3 always aborts.

Under full write traffic an apply switches within 256 cycles, counted from
the ``APPLY`` write to the switch, when every burst accepted on an affected
port is at most 16 beats long. A longer burst accepted just before the apply
adds its own data time to that figure, one cycle for each beat beyond 16. A
longer burst to a non-coherent window also adds the ACE W beats of its extra
pieces, 4 cycles for each piece beyond the three that a 16-beat burst can
have.

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one address or
resource. Where it says the order is free, a test must accept either order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - outcome
   * - Writes from both ports to one line, disjoint bytes
     - Both merge into one line buffer. Each commits in its own stream order,
       and the order between the two is free. The line holds both.
   * - Writes from both ports, or from two unordered streams of one port, to
       the same bytes
     - The write placed second waits until the first has committed, so the
       bytes end with the value of the write placed second. Which is placed
       first is free.
   * - Two writes of one stream to the same bytes
     - The younger commits after the older, so the younger value stays.
   * - Pieces of one burst
     - They never share a byte, and the order in which they commit is free.
   * - A full line's last commit against a coherent write to the line waiting
       to be placed
     - The waiting write is placed in the line without a WriteBack or a new
       ownership request in between, unless the line is closed. A closed line
       is written back first and then requested again.
   * - Read against a write to the same address
     - A read whose AR is accepted after the device received the write's B
       returns the written data. A read and a write in flight together return,
       for each byte, either value.
   * - Read waiting on a line that keeps receiving writes
     - The line takes no new pieces from the moment the read waits, is
       written back after the writes already in it commit, and the read then
       issues.
   * - Reads from both ports to one line
     - Both are outstanding together. Their order is free.
   * - Snoop against a commit to the same line in the same cycle
     - The commit comes first. The snoop data contain the write and
       PassDirty counts it.
   * - Snoop against a write whose commit is one or more cycles away
     - The write does not commit while the snoop reads the line. If the
       snoop invalidates the line, the write's bytes stay pending, the line
       is requested again and the write commits after it is owned again,
       with its stream waiting behind it. After a ReadOnce snoop the write
       commits once the snoop data have been read out and the CR handshake
       has taken place.
   * - Snoop against an evicting line, WriteBack or Evict not yet issued
     - The snoop is answered as for an owned line. An invalidating snoop
       cancels the eviction, and after a ReadOnce snoop it goes ahead.
   * - Snoop against an evicting line, WriteBack issued
     - Answered at once with DataTransfer, IsShared and WasUnique from the
       line being written back. The WriteBack completes as usual.
   * - Snoop against a line whose ownership response is in flight
     - Answered as not held. The ownership response then makes the line
       owned as usual.
   * - Two non-coherent writes to one address from one stream
     - They reach memory in stream order.
   * - Non-coherent pieces of one burst
     - Their WriteNoSnoops can be outstanding together, and their order at
       memory is free.
   * - WriteNoSnoop against a WriteBack or Evict, both waiting for AW
     - During an apply, from cycle 3 until the switch, the WriteNoSnoop goes
       first, except that one WriteBack or Evict already chosen for AW and
       the W beats of the WriteBacks already issued go ahead of it. These
       are at most six lines, four waiting in the engine for their data and
       two in its W buffer.
       Otherwise their order is free.
   * - Two non-coherent writes to one address from unordered streams
     - Each takes its own line buffer, and their order at memory is free.
   * - Coherent write against a held non-coherent line of the same address,
       or the reverse
     - The new write waits until the held line is released.
   * - Ownership error against younger writes
     - Every write waiting in the line and everything ordered behind them is
       dropped with SLVERR. Later writes of the marked streams are dropped
       until ``DROP_STICKY`` is cleared. Unordered writes in other lines are
       unaffected.
   * - WriteNoSnoop error against younger writes
     - As for an ownership error, for that piece and everything ordered
       behind it.
   * - WriteNoSnoop error against the other pieces of its burst
     - Pieces that committed stay visible. Whether each other piece commits
       or is dropped is free. The burst answers SLVERR.
   * - B responses of one port
     - In AW acceptance order, whatever the IDs, errors and the order in
       which pieces finish.
   * - ``bready`` held low on one port
     - That port stops taking AWs once its B entries are all reserved. Its
       commits, its reads, the other port, RACK, snoops and CPU traffic are
       not affected.
   * - Apply against traffic
     - Bursts accepted before the stop complete under the old configuration.
       AW and AR taken after the resume are decoded under the new one.
       Nothing is lost, duplicated or reordered. Unaffected ports keep
       running.
   * - Shadow register write, or a second ``APPLY``, during an apply
     - Refused with ``apb_pslverr``, nothing changes.
   * - Quiesce against W beats ahead of their AW
     - The beats stay buffered and their AW waits. After the resume the AW
       is decoded under the new configuration and takes the buffered beats.
       ``wready`` is low while the buffer is full.
   * - Snoop during an apply
     - Answered as usual. A line taken by the snoop during the drain is
       requested again and the drain waits for it.
   * - Window flipped from coherent to non-coherent with writes in flight
     - The drain commits those writes and writes their lines back before the
       switch. Writes after the resume are non-coherent.
   * - ``DROP_STICKY`` clear against a write placed in the same cycle, or
       accepted before the clear
     - Whether that write is dropped is free.
   * - Two error events in one cycle
     - Either is logged, both are counted.

Results
-------

The measured figures are in the README with the make target that measured
them.
