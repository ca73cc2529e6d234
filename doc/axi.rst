AXI master and clock crossing
=============================

Every unit that uses DRAM is a client of one of two arbiters, the read arbiter
(``amv_axi_rd_arb``) and the write arbiter (``amv_axi_wr_arb``). Their outputs
meet in the AXI port guard (``amv_axi_guard``), which drives the block's AXI4
master port and keeps it legal when the core is reset with transactions in
flight. The arbiters run on the core clock and reset. The guard runs on the
core clock and on its own reset, ``por_n``, and it gives the core its reset.

Arbitration
-----------

A client's number is its AXI ID, and the numbers are those of ``amv_axi.vh``
(seven read and seven write clients). A lower number has priority over a higher
one. Each cycle the arbiter grants the lowest-numbered client with a legal
request, so one read and one write burst can be issued every cycle. No fairness
rule applies beyond the fixed order, so you must make sure that the
high-priority clients leave bandwidth for the others.

Responses are routed by ID. AXI keeps the responses of one ID in order, so a
client sees its own bursts complete in the order it issued them, while bursts
of different clients may complete in any order.

Client rules
~~~~~~~~~~~~

A client gives the start address and ``len`` of a burst. The arbiter supplies
the size (32 bytes) and the burst type (INCR). The client must keep these rules:

* It raises ``cl_arvalid`` only when its buffer can take the whole burst, and it
  takes every read beat in the cycle that its ``cl_rvalid`` bit is high. R and B
  have no ready toward the clients. The arbiters hold ``m_rready`` and
  ``m_bready`` high, except in the cycles in which they send a local answer
  (see below).
* It raises ``cl_awvalid`` only when the whole burst of data is ready in its own
  buffer. After the address is taken it presents the data beats in address
  order. It may present data as soon as the address is taken, and it should
  not pause inside a burst, because every other writer waits behind it.
* It leaves ``wlast`` to the arbiter, which counts the beats of each burst.

Request checks
~~~~~~~~~~~~~~

The arbiters check every request. A legal request is aligned to 32 bytes, has
``len`` of at most 15 and ends in the 4 KB page where it starts. An illegal
request never reaches the port. The arbiter takes it like a legal one, in the
same priority order, and answers it itself with SLVERR: a read gets ``len`` + 1
beats and a write has its data beats taken and gets one write response, in the
client's own order behind its earlier bursts. The client then fails as it does
on an error response from DRAM.

The answer keeps the order of the client's ID as follows:

* Each arbiter counts the open bursts of every client, from the grant to the
  last read beat or to the write response.
* A read answer starts when the client has no open burst left. Its beats carry
  zero data and ``rresp`` SLVERR, one a cycle, with ``rlast`` on the last.
* A write burst's place in the order queue is kept, so its data beats are taken
  from the client in address order like any other and dropped. The response
  is sent when its last beat has been taken and the client has no open burst
  left.
* The client gets no further grant until its answer has been sent, so no later
  burst of the same ID can overtake it. Other clients are served meanwhile.
* In a cycle that carries a local beat or response, the arbiter holds
  ``m_rready`` or ``m_bready`` low, so a response from the port waits one
  cycle.

The arbiter reports each illegal request in the cycle after it is taken, with
the client number and the checks that failed. The register block sets
``AXI_ILLEGAL`` and keeps the report in ``ERROR_INFO`` bits 23:16. When a read
and a write request are reported in the same cycle, ``ERROR_INFO`` keeps the
write. The local SLVERR answers never reach the port, so they do not set
``AXI_ERROR``.

Write ordering
~~~~~~~~~~~~~~

The write arbiter queues the ID and length of each granted burst and takes
write data only from the client at the head of that queue. Data of different
bursts is therefore never interleaved, and W follows AW order on the port. Up to
four bursts can be granted ahead of their data. When one burst ends, the next
one's first beat follows in the next cycle, so back-to-back bursts have no idle
beat.

Latencies
~~~~~~~~~

==============================================  ======
Path                                            Cycles
==============================================  ======
Client address taken to arbiter output          1
Client address taken to its first beat taken    1
Client beat taken to arbiter output             1
Read beat or write response to the client       1
Illegal request taken to its report             1
Guard register slices (AR, AW, W)               1 each
Guard path for R and B                          0
==============================================  ======

Arbiter ports
~~~~~~~~~~~~~

``N`` is the parameter ``CLIENTS`` (``AMV_RD_CLIENTS`` or ``AMV_WR_CLIENTS``).
Client fields are packed, client 0 in the lowest bits.

==================  =====  ==========  =========================================
Port                Dir    Width       Description
==================  =====  ==========  =========================================
``cl_arvalid``      in     N           Read request per client
``cl_arready``      out    N           Request taken
``cl_araddr``       in     40 N        Byte address, 32-byte aligned
``cl_arlen``        in     8 N         Beats minus one, at most 15
``cl_rvalid``       out    N           Read beat for this client
``cl_rdata``        out    256         Read data, shared by all clients
``cl_rresp``        out    2           Response of the beat
``cl_rlast``        out    1           Last beat of the burst
``cl_awvalid``      in     N           Write request per client
``cl_awready``      out    N           Request taken
``cl_awaddr``       in     40 N        Byte address, 32-byte aligned
``cl_awlen``        in     8 N         Beats minus one, at most 15
``cl_wvalid``       in     N           Write beat ready
``cl_wready``       out    N           Write beat taken
``cl_wdata``        in     256 N       Write data
``cl_wstrb``        in     32 N        Byte strobes
``cl_bvalid``       out    N           Write response for this client
``cl_bresp``        out    2           Response, shared by all clients
``illegal_valid``   out    1           Illegal request taken in the last cycle
``illegal_client``  out    4           Its client number
``illegal_check``   out    3           Failed checks: bit 0 not aligned, bit 1
                                       over 16 beats, bit 2 across a 4 KB page
==================  =====  ==========  =========================================

The memory side of each arbiter (``m_ar*``, ``m_r*``, ``m_aw*``, ``m_w*``,
``m_b*``) carries the usual AXI fields without size and burst type, and
connects to the ``core_*`` ports of the guard. The guard has no ``wlast``
input because it counts the beats itself.

Core reset
----------

The guard has register slices on AR, AW and W, and counts outstanding read
bursts (from acceptance to the last beat) and write bursts (from acceptance to
the response). It takes at most 63 of each and at most eight write bursts whose
data is not complete. It takes write data from the core only for addresses it
has accepted, and presents it on the port only after the address has been
accepted there, so W never runs ahead of AW.

The guard samples ``rst_n`` on ``clk`` through two registers and resets the
core from that copy (``core_rst_n``). The core reset therefore takes effect at
the second rising edge of ``clk`` after ``rst_n`` falls, and every register of
the core, the arbiters included, changes only at clock edges. At that same
edge the guard closes its core side: ``core_arready``, ``core_awready`` and
``core_wready`` go low, and ``core_rvalid`` and ``core_bvalid`` stay low. Every
core-side input of the guard's own registers is gated with the open state, so
the values that the arbiters take in their reset never reach those registers.
The guard then does the following:

1. An address already in a slice stays valid and stable on the port until it
   is accepted.
2. Every write burst whose address the guard has accepted is completed. Beats
   already taken from the core are sent as they are, and the remaining beats
   are sent with ``wstrb`` zero, up to and including ``wlast``. The filler
   starts at the edge at which the core reset takes effect.
3. ``rready`` and ``bready`` are held high, and every read beat and write
   response is absorbed without reaching the core.
4. The core side stays closed after ``rst_n`` rises until nothing is
   outstanding: no read or write burst open, no write data left. It opens no
   earlier than the third rising edge of ``clk`` after ``rst_n`` rises.

The core therefore never sees a response to a request made before its reset. A
request that the core presents in the first cycle after its reset waits,
valid, until the guard opens. ``make unit-axi_guard`` measured up to about
750 cycles with 63 reads open and slow memory.

Note that a filled write burst leaves memory partly written. Software should
set the stop bit and wait for ``STATUS.IDLE`` before a core reset, so that the
guard has nothing to drain.

``axi_idle`` is high, one cycle late, while nothing is outstanding and no write
data is left. The control unit reads it for the idle status. ``por_n`` resets
the guard itself, asserted asynchronously and released through a
synchronizer, and must never be asserted with transactions outstanding on
the port. It also resets the sampling registers of ``rst_n``, so the core is
in reset from the moment ``por_n`` falls. While the guard is in reset it
drives ``rready`` and ``bready`` low, so that no response is taken. Both rise
in the first cycle after the reset ends.

Guard ports
~~~~~~~~~~~

The core side ports (``core_ar*``, ``core_r*``, ``core_aw*``, ``core_w*``,
``core_b*``) mirror the arbiters' memory side. The port side uses the AXI4
names with the prefix ``m_axi_``.

===================  =====  =====  ========================================
Port                 Dir    Width  Description
===================  =====  =====  ========================================
``clk``              in     1      Core clock
``por_n``            in     1      Power-on reset of the guard
``rst_n``            in     1      Core reset input, sampled on ``clk``
``core_rst_n``       out    1      Reset of the core's registers, asserted
                                   and released at edges of ``clk``
``m_axi_arsize``     out    3      Always 5 (32 bytes)
``m_axi_arburst``    out    2      Always INCR
``m_axi_awsize``     out    3      Always 5 (32 bytes)
``m_axi_awburst``    out    2      Always INCR
``axi_idle``         out    1      Nothing outstanding on the port
===================  =====  =====  ========================================

Buffers
-------

``amv_sync_fifo`` keeps its words in an ``amv_ram_1r1w`` behind a head buffer
of two words. A word written into an empty FIFO is at the output in the next
cycle, and the FIFO takes and gives one word per cycle at any level. Its depth
need not be a power of two. ``in_ready`` is a flop and stays low in reset and in
the first cycle after it. ``amv_reg_slice`` is a two-entry slice with
registered ready, which follows the same reset rule.

By default the FIFO counts the pop of the current cycle when it decides to read
ahead from the RAM, so the RAM read and write enables wait on ``out_ready``.
Set ``LATE_POP`` where ``out_ready`` settles late in the cycle. The enables are
then formed from registers alone and the head buffer holds three words, which
keeps one word per cycle. The behaviour at the ports is the same in both
forms. The assembly core sets it on its data and configuration queues, whose
pops follow the issue decision.

Clock crossing
--------------

``amv_async_fifo`` crosses data between two clocks with Gray-code pointers. A
word written on ``wr_clk`` reaches ``rd_valid`` after three or four edges of
``rd_clk``. The depth is ``2**ADDR_W`` words.

Resets
~~~~~~

Either reset empties the FIFO on both sides. A side's own reset closes that
side at once, and the other side closes on edges of its own clock through a
reset handshake, so nothing that leaves the FIFO toward a running side
changes between that side's clock edges. While either side is in reset or the
FIFO reopens, ``wr_ready`` and ``rd_valid`` are low, except for the held word
described below. Each reset input must be released on an edge of its own
clock (``amv_reset_sync``).

=====================  =========================================================
Event                  Result
=====================  =========================================================
Write side reset       A word on ``rd_valid`` that has not been taken is held
                       until it is taken. Every other word in the FIFO is
                       dropped. ``rd_valid`` falls once the write side's flag
                       has crossed, three edges of ``wr_clk`` and two of
                       ``rd_clk`` after the reset, so words taken before then
                       still leave.
Read side reset        Every word in the FIFO is dropped, and ``wr_ready``
                       falls once the read side's request has crossed, three
                       edges of ``rd_clk`` and three of ``wr_clk`` after the
                       reset. Words written before then are dropped too.
Both at once           Every word in the FIFO is dropped.
=====================  =========================================================

No word is ever delivered twice or out of order. Apart from a held word and
the words taken before the read side follows a write side reset, no word
written before a reset is delivered after it. A write in the first cycle
after a reset ends is held until ``wr_ready`` rises. With clock periods from
1.0 ns (write) and 3.7 ns (read) to 4.1 ns and 1.3 ns, ``make unit-async_fifo``
measured 13 to 62 write cycles from the release to the first accepted word.

The read side leads a four-phase handshake. It raises its close request, the
write side closes and acknowledges while it sees the request, and the read
side drops the request when it sees the acknowledge and opens once the
acknowledge has fallen again. A write side reset raises a flag, which makes
the read side close and ask, and which holds the write side closed until it
sees the request. The handshake registers are cleared only while both resets
are asserted, so the reset of one side never cuts a handshake short and
neither side ever acts on a request or acknowledge from an earlier round.
Each side sees its own reset through a synchronizer, and its port stays
closed from the reset until four edges after its release, by which time its
handshake has closed the link. Each side crosses the other's signals in two
flops. The read side stops presenting words as soon as it sees the flag, and
the cleared write pointer crosses in one flop more, so it never reaches a
running read side.

A read side reset alone leaves the read pointer as it was, because the write
side may still be open and sees that pointer. Once the link is running again,
the read side clears its pointer once any held word has been taken, and then
opens. Its acknowledgement reaches the write side one read
cycle later and crosses in two flops, and the write side opens on the next
edge. The pointers cross in three flops, so the cleared read pointer has
settled on the write side before it opens.
