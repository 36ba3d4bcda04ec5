Sylvite-LSR interface specification
===================================

Sylvite-LSR warps and composites up to four layers per eye into two
display streams. It samples each layer over groups of 6 x 2 pixels and
hands on one 2 x 2 quad of output pixels per clock. Software drives it through an APB4 register file, places
layer textures, meshes and descriptor rings in memory, and reads the
results on two AXI4-Stream display outputs and in writeback images.

This document specifies what you see at the ports and in the registers.
It is written so that a testbench and a reference model can be built from
it alone. Unit internals are not specified here.

Clock and reset
---------------

The block runs on one clock, ``i_clk``, at 450 MHz. ``i_rst_n`` is a
synchronous active-low reset and the only reset. While ``i_rst_n`` is low
and in the cycle it is sampled low, every register returns to its reset
value, every queue empties, ``o_pready`` is low, ``o_rready`` and
``o_bready`` are low, and every valid output (``o_arvalid``,
``o_awvalid``, ``o_wvalid``, ``o_disp_tvalid``) is low. The first APB
access can start in the first cycle after ``i_rst_n`` is sampled high.
The display outputs and the write master drop their valid and ready
outputs as soon as ``i_rst_n`` is low, even in the middle of a frame or a
burst, and do not take ``i_disp_tready``, ``i_awready``, ``i_wready`` or
``i_bvalid`` in such a cycle. A write burst that was started before the
reset is not finished after it.

A read or write issued before a reset must not be answered after it,
because its ID would match a new request. You must reset the block
together with its interconnect, or first clear ``CTRL.ENGINE_EN``, wait
until ``STATUS.IDLE`` reads 1, and then reset. Clearing ``CTRL.ENGINE_EN``
stops the issue of display and writeback groups. Groups already issued
complete, so the wait for ``STATUS.IDLE`` follows the reads they still
need.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``i_clk``
     - 1
     - in
     - clock
   * - ``i_rst_n``
     - 1
     - in
     - synchronous reset, active low
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - 1
     - in
     - APB4 control
   * - ``i_paddr``
     - 16
     - in
     - APB4 byte address
   * - ``i_pwdata``, ``o_prdata``
     - 32
     - in, out
     - APB4 data
   * - ``i_pstrb``
     - 4
     - in
     - APB4 byte strobes
   * - ``i_pprot``
     - 3
     - in
     - APB4 protection, bit 0 privileged, bit 1 non-secure
   * - ``o_pready``, ``o_pslverr``
     - 1
     - out
     - APB4 response
   * - ``o_ar*``
     -
     - out
     - AXI4 read address: ``o_araddr`` 40, ``o_arid`` 4, ``o_arlen`` 8,
       ``o_arsize`` 3, ``o_arburst`` 2, ``o_arprot`` 3, ``o_arcache`` 4,
       ``o_aruser`` 8 (stream ID), with ``i_arready``
   * - ``i_r*``
     -
     - in
     - AXI4 read data: ``i_rdata`` 256, ``i_rid`` 4, ``i_rresp`` 2,
       ``i_rlast``, with ``o_rready``
   * - ``o_aw*``
     -
     - out
     - AXI4 write address, fields as for reads, ``o_awuser`` 8
   * - ``o_w*``
     -
     - out
     - AXI4 write data: ``o_wdata`` 256, ``o_wstrb`` 32, ``o_wlast``
   * - ``i_b*``
     -
     - in
     - AXI4 write response: ``i_bid`` 4, ``i_bresp`` 2, with ``o_bready``
   * - ``o_disp_tvalid[e]``, ``i_disp_tready[e]``
     - 2
     - out, in
     - display output e handshake
   * - ``o_disp_tdata[e]``
     - 2 x 64
     - out
     - two pixels per beat
   * - ``o_disp_tuser[e]``
     - 2
     - out
     - first beat of a frame
   * - ``o_disp_tlast[e]``
     - 2
     - out
     - last beat of a line
   * - ``o_ctx_irq``
     - 8
     - out
     - interrupt of context c, level
   * - ``o_irq``
     - 1
     - out
     - global interrupt, level

The APB4 slave answers every access with exactly one wait-free cycle in the
access phase: ``o_pready`` is high in every access phase outside reset.
The AXI4 masters follow AXI4 with these restrictions: every read is an
INCR burst of 32-byte beats (``o_arsize`` = 5) that does not cross a 4 KB
boundary, every write is an INCR burst of two 32-byte beats, and
``o_arcache`` and ``o_awcache`` are 4'b0011. Read data on one ID must
return in request order, as AXI4 requires. Data on different IDs may
return in any order and interleaved at beat level is not supported:
``i_rlast`` must close one burst before another burst's beat starts on any
ID.

Display outputs
---------------

A frame of display output e is ``height`` lines of ``width`` / 2 beats.
Beat k of a line carries pixels 2k and 2k+1: ``tdata[29:0]`` holds pixel
2k, ``tdata[59:30]`` pixel 2k+1 and ``tdata[63:60]`` is zero. A pixel word
holds red in bits 9:0, green in 19:10 and blue in 29:20. ``tuser`` is high
on the first beat of a frame only, and ``tlast`` on the last beat of each
line.

In two-panel layout (``CTRL.LAYOUT_SBS`` = 0) eye 0 drives output 0 and eye
1 drives output 1, independently. In side-by-side layout both outputs form
one panel link of 2 x ``width`` pixels per line: output 0 carries the left
half from eye 0 and output 1 the right half from eye 1. The two outputs
then present the same beat position in the same cycle, ``tvalid`` is
asserted on both together, and the sink must assert both ``tready``
signals together.

If you set ``LAYOUT_SBS`` while the outputs run, a beat that an output
shows stays shown until it is taken, an output that has started a frame
finishes it, and the two outputs go in step at the first frame that both
then start. The sink must assert both ``tready`` signals together from the
write on.

The sinks are panel-timed. Before the first beat of a frame is available
``tvalid`` stays low. From the first beat of a frame to its last beat, a
cycle with ``tready`` high in which the next beat is not yet available is
an underrun: the output sends a beat with both pixels set to
``UNDERRUN_COLOR`` (``tuser`` low, ``tlast`` as for that position),
increments ``UNDERRUN_CNTe``, and sets ``IRQ_STATUS.UNDERRUNe``. The
pixels of that beat are dropped when they are produced later, so the
frame keeps its length and line order. The first beat of a frame is never
filled. The lines of row pairs that the scheduler skips receive no pixels
and are filled in the same way (see Lead and underrun recovery).

The first beat of a frame counts as available only once the frame's first
n lines are complete in the output's line buffer, where n is
``LEAD_TARGET`` - 1 limited to the range 1 to 5, or ``height`` when that is
smaller. Before a scan starts, the scheduler issues row pairs until its
lead reaches ``LEAD_TARGET``, so the scan of every frame starts with that
lead in the line buffer and not only in the scheduler. When the engine is
ahead of the sink, those lines are complete before the vertical blank ends
and the first beat is not delayed. When it is behind, the first beat comes
after the end of the vertical blank.

Once ``tvalid`` is high, ``tdata``, ``tuser`` and ``tlast`` hold until the
beat is taken, fill beats included, whatever is written meanwhile to
``CTRL``, ``LEAD_TARGET`` or ``PANEL_SIZE``. A fill beat shown while
``tready`` is low is therefore sent as fill even when its pixels arrive
before it is taken. It counts as one underrun beat, and its pixels are
dropped.

The output decides whether to show a fill from its own registered state,
never from the current ``tready``. To avoid holding a fill through the
horizontal blank, ``tvalid`` stays low after the last beat of a line while
the next line's first beat is not available, until two cycles before the
sink is expected to raise ``tready`` again. The output takes that time from
the previous line, as the cycles from the taking of its last beat to the
next cycle with ``tready`` high. Until it has timed one such blank after
reset, and always in side-by-side layout, ``tvalid`` stays high from a
frame's first beat to its last. The sink must therefore keep its horizontal
blank from line to line. A sink that shortens its blank by more than two
cycles can find ``tvalid`` low in its first ready cycle of a line.

A pixel that is protected is sent as zero (black) unless
``DISP_SECURE.SECURE`` is 1.

When you first set ``CTRL.ENGINE_EN`` after reset, each enabled eye
starts at line 0 of its first frame with a cold texel cache. A frame whose
scan began before the enable was set, which happens when the enable is
cleared and set again during a frame, may be filled in any part. Every
later frame shows no underrun at a load that the engine sustains, and this
includes the cold first frame, whose scan waits for its first lines as
described above. A load is sustained when the engine, starting from the
cache state at the enable, issues every slice of the frame and delivers
its pixels in less time than the sink takes to scan the slice.

The output of a disabled eye (``CTRL.ENGINE_EN`` or its ``CTRL.EYEe_EN``
clear) keeps ``tvalid`` low. When the enable is cleared during a frame,
that frame is first sent to its end, and so is the next frame when its
first lines were already issued. Lines of these frames that were not
issued are sent as fill.

Every output pixel appears exactly once per frame, in raster order.

Geometry and layers
-------------------

Each eye has a frame of ``width`` x ``height`` pixels
(``PANEL_SIZE``), each a multiple of 16 from 16 to 2160. Pixel (x, y) has
its centre at (x + 0.5, y + 0.5) in panel coordinates.

An eye has four layer slots. Slot s = 4 x eye + layer is owned by the
context named in ``SLOT_OWNER``. Its binding (surface, format, warp mode,
mesh) is written in the owner's context page, and its pose (homography and
destination rectangle) in the global page. A layer covers pixel (x, y)
when its slot has a valid owner, its binding is enabled, and
x0 <= x < x1 and y0 <= y < y1 for its destination rectangle. A rectangle
with x1 <= x0 or y1 <= y0 covers nothing. Layers composite bottom (layer 0)
to top (layer 3) over the eye's background colour.

Layer textures are premultiplied by alpha. Texel (i, j) of a layer has its
centre at (i + 0.5, j + 0.5) in texel coordinates, and the layer is
``width`` x ``height`` texels (each 1 to 4096).

.. list-table:: Formats
   :header-rows: 1

   * - Format
     - Code
     - Bytes per texel
     - Layout
   * - RGBA8
     - 0
     - 4
     - R 7:0, G 15:8, B 23:16, A 31:24
   * - RGB10A2
     - 1
     - 4
     - R 9:0, G 19:10, B 29:20, A 31:30
   * - YUV420
     - 2
     - 2 (luma), 4 (chroma)
     - luma plane of 16-bit samples, value in bits 15:6; chroma plane at
       half size in both directions, Cb in bits 15:6 and Cr in 31:22

Texel j, i of a plane is at byte address base + j x pitch + i x bytes.
Bases are 64-byte aligned and pitches are multiples of 64 bytes. The
chroma plane of a YUV layer has (width + 1) / 2 by (height + 1) / 2
samples and the same pitch as the luma plane.

Components expand to 10 bits: an 8-bit value c becomes {c, c[7:6]}, and a
2-bit alpha a becomes {a, a, a, a, a}. Border and fill colours are RGBA8
words and expand the same way.

Number formats and arithmetic
-----------------------------

The engine is bit-exact to the arithmetic below. Shifts of signed values
are arithmetic (floor). "sat26" clamps to the signed 26-bit range.

Positions
~~~~~~~~~

A position P = (px, py) is a signed 26-bit value with 12 fraction bits, in
panel pixels. Each output pixel gets three positions, one per colour
channel, so a quad gets 12. Sample index s = 3 x p + c for pixel p (0 for
(x, y), 1 for (x + 1, y), 2 for (x, y + 1), 3 for (x + 1, y + 1)) and
channel c (0 red, 1 green, 2 blue).

For a display pixel (x, y), let tx = 2x + 1 and ty = 2y + 1. For a
writeback pixel (dx, dy) at scale 1/2^k, let tx = (2 dx + 1) << k and
ty = (2 dy + 1) << k. Then tx / 2 and ty / 2 are the sample point in panel
pixels. A layer covers a writeback pixel when it covers the panel pixel
(tx >> 1, ty >> 1) that holds the pixel's sample point.

In homography-only mode every channel gets px = tx << 11, py = ty << 11.

In mesh mode the position of channel c comes from the layer's mesh. Vertex
(i, j) of the mesh is at byte address mesh_base + (j x (width / 16 + 1) + i)
x 32 and holds six signed 32-bit values with 16 fraction bits in the order
R.x, R.y, G.x, G.y, B.x, B.y, then 8 reserved bytes. ``width`` is the panel
width. With i = tx >> 5, j = ty >> 5, ax = tx & 31 and ay = ty & 31, each
coordinate of channel c is

  p = sat26(((32 - ax)(32 - ay) V(i, j) + ax (32 - ay) V(i + 1, j)
  + (32 - ax) ay V(i, j + 1) + ax ay V(i + 1, j + 1)) >> 14)

where V is that coordinate of channel c in the vertex.

The mesh holds (width / 16 + 1) x (height / 16 + 1) vertices of the panel
size, and the reserved bytes of a vertex are ignored. The two pixels of a
quad row share i and the two rows share j at every scale, so a quad uses
the four vertices of one cell.

Homography
~~~~~~~~~~

Each layer slot has a homography h0 to h8 (row-major, ``H0`` to ``H8``),
each a signed 32-bit register. h0, h1, h3, h4 and h8 have 24 fraction
bits, h2 and h5 have 16, and h6 and h7 have 40. The homography maps a
panel position to texel coordinates. With exact integer products, whose
sum fits in 59 bits before the shift:

  X = ((h0 px + h1 py) >> 2) + (h2 << 18)

  Y = ((h3 px + h4 py) >> 2) + (h5 << 18)

  W = ((h6 px + h7 py) >> 2) + (h8 << 26)

X and Y are scaled by 2^34 and W by 2^50. X fits in 58 bits and W in 59.
In homography-only mode px and py have two zero low bits, so the shift
drops nothing there.
The divider uses Xt = X >> 16 and Yt = Y >> 16.

Perspective divide
~~~~~~~~~~~~~~~~~~

A sample is border when W <= (``W_THRESH`` << 26) or W < 2^16. This covers
every W at or behind the eye when ``W_THRESH`` >= 0. Otherwise let n be the
bit index of the leading one of W (16 <= n <= 57), and

  m = W >> (n - 23) when n >= 23, else W << (23 - n), so 2^23 <= m < 2^24

  r = floor((2^47 - 1) / m), a 24-bit quotient

  u = sat26((4 Xt r + e) >> (n - 16)), v = sat26((4 Yt r + e) >> (n - 16))

where e = 2^(n - 17) for n > 16 and 0 for n = 16, so u and v are rounded
to nearest. u and v are signed 26-bit texel coordinates with 10 fraction
bits.

Bilinear sampling
~~~~~~~~~~~~~~~~~

For a sample that is not border, su = u - 512 and sv = v - 512,
i0 = su >> 10, fx = su & 1023, j0 = sv >> 10, fy = sv & 1023. The four taps
are (i0, j0), (i0 + 1, j0), (i0, j0 + 1) and (i0 + 1, j0 + 1) with weights
(1024 - fx)(1024 - fy), fx (1024 - fy), (1024 - fx) fy and fx fy. A filtered
component keeps four fraction bits beyond the 10-bit texel, to avoid
adding a rounding step before the YUV matrix and between layers:

  f = (w0 t0 + w1 t1 + w2 t2 + w3 t3 + 2^15) >> 16

so f runs from 0 to 16368 (1023 x 16).

For RGBA8 and RGB10A2 layers, a tap outside the layer (i < 0, i >= width,
j < 0 or j >= height) reads as the layer's border colour. A border sample
gives the border colour itself, as b << 4 for each 10-bit component b.

Channel c of a pixel filters component c and alpha at sample s = 3p + c.

YUV 4:2:0
~~~~~~~~~

A YUV layer takes a luma slot and then a chroma slot. A YUV sample with
u < 0, u > 1024 x width, v < 0 or v > 1024 x height, or that is border,
gives the border colour. Otherwise luma is filtered at (u, v) and chroma
at

  uc = (u + 512 x ``SITE_X``) >> 1, vc = (v + 512 x ``SITE_Y``) >> 1

with the bilinear rule above, except that taps clamp to the plane's edges
in both planes. ``SITE_X`` = 0 places chroma sample i at luma x = 2i + 1
(centred), and 1 places it at 2i + 0.5 (co-sited with luma column 2i).
``SITE_Y`` is the same for rows. With the filtered Y, Cb and Cr of four
fraction bits, channel c is

  k = sat10((m[3c] (Y - 16 yo) + m[3c + 1] (Cb - 16 co) + m[3c + 2] (Cr - 16 co) + 2^13) >> 14)

with the signed 16-bit coefficients m[0] to m[8] (10 fraction bits) and
the offsets yo and co of ``YUV_*``, where sat10 clamps to 0 to 1023. The
layer's colour is then s = k << 4 and its alpha a = 16368.

When either slot of a YUV layer completes as fill, because its context
halted between the two slots or a pass was released under the lead floor
(see Texel cache), the whole layer is composited with the context's fill
colour.

Composition
~~~~~~~~~~~

Composition runs with four fraction bits. Each channel of a pixel starts
at d = b << 4 for the eye's background colour b (``BG_COLORe``), and each
covering layer, bottom to top, is composited with its filtered colour s
and alpha a of that channel:

  t = (16368 - a) d, q = (t + 8) >> 4, d = min(16368, s + ((q + 512 + ((q + 512) >> 10)) >> 10))

The output component is min(1023, (d + 8) >> 4). Writeback images take
this component, and the display outputs take the sharpen stage's result.

A layer whose context is halted, or is being reset, is composited with the
context's fill colour (each 10-bit component c as s = c << 4) and reads
no memory.

A composited pixel is protected when a covering layer whose binding has
``PROTECT`` set gave any non-zero filtered colour or alpha to it. A layer
shown in its context's fill colour counts as well. A writeback job of a
context that is not secure does not read a protected layer's texels (its
mesh is still read, in the job's context) and marks every pixel that the
layer covers as protected.

Sharpen
~~~~~~~

Each eye has a 3x3 sharpen stage after composition, with signed 8-bit
coefficients k00 to k22 (k(i, j) for row i and column j) and a 4-bit
shift. It takes each channel's composited d with its four fraction bits,
before the output rounding of composition, so d runs from 0 to 16368. For
each channel

  S = sum over i, j = 0 to 2 of k(i, j) d(x + j - 1, y + i - 1)

  o(x, y) = sat10((S + 2^(shift + 3)) >> (shift + 4))

where S is exact and sat10 clamps to 0 to 1023. Coordinates outside the
frame are replaced by the nearest edge pixel. With k11 = 1, every other
coefficient 0 and a shift of 0, o equals the output component of
composition.

When ``SHARPk_K2.ENABLE`` is 0 the stage passes each pixel as the output
component of composition, min(1023, (d + 8) >> 4), and each pixel keeps
its own protected flag. When it is 1, a sharpened pixel is protected when
any pixel of its 3x3 window is. The sharpen registers and the panel size
are taken at the first quad of each frame.

A quad with a non-zero skip count starts a row pair after skipped row pairs.
Before it takes that quad, the sharpen sends the lower line of the row pair
before the skip as it sends a frame's last line, with the line below
replaced by that line itself. It then sharpens the first line of the new row
pair as a frame's first line, with the line above replaced by that line
itself. No output pixel is computed from a skipped line, and the protected
rule is the same as within a frame.

Slices, poses and commits
-------------------------

Each eye's frame is cut into slices of 16 lines. The engine produces a
slice as eight row pairs, and a row pair as groups from left to right. A
group is three quads side by side (6 x 2 pixels) at x = 6g, so the last
group of a line is cut by the right edge when ``width`` is not a multiple
of 6. The eyes progress together, interleaved one row pair at a time.

Within a group the layers are issued bottom to top. A layer in homography
mode takes one slot for the group and a layer in mesh mode one slot for
each quad it covers, left to right. A YUV layer takes its luma slot before
its chroma slot, quad by quad in mesh mode. A group that no layer covers
takes one background slot. Each slot carries the group's live quads (those
inside the panel) and a 12-bit mask of the pixels its layer covers.

Writeback work is walked the same way inside each 16 x 16 tile of the
scaled image. Each row pair of a tile holds groups at tile columns 0, 6 and
12, the last one cut to two quads by the tile edge, and a group with no
quad inside the image is not issued. The live quads of a writeback group
are those inside both the tile and the image.

Poses (``H0`` to ``H8``, ``RECT0``, ``RECT1`` of the eye's four slots) are
written into shadow registers. Writing 1 to ``POSE_COMMIT.EYEe`` requests a
commit for eye e. The engine takes the request when it issues the first
group of the eye's next slice: every group of that slice and later uses the
values the shadow registers held when the request was taken. A request
whose APB access completes in cycle t is taken by the first slice start in
cycle t + 1 or later, and a slice start in cycle t itself does not take
it. The same rule holds for a shadow register write, which a commit taken
in cycle t does not see. Several requests before one slice start are taken
once.

Layer bindings (``B_*`` of a slot) are written in the owner's context page
into shadow registers. Writing 1 to ``C_BIND_COMMIT.EYEe`` in the page of
context c requests a binding commit of the slots of eye e that context c
owns, and leaves the other slots of the eye alone. A request from a context
that owns no slot of the eye has no effect. The request is taken at the
eye's next frame commit point, with the same cycle rule. The frame commit
point is reached before the first group of the eye's next frame is issued
and before that frame's mesh rows are fetched. It is reached once the first
row pair of the current frame's last slice has been issued, so a request
that completes later waits for the frame after next. Groups of the old
frame still in flight keep their old bindings.

A binding commit request stays pending until the frame commit point takes
it, or until a ``SLOT_OWNER`` change drops every slot it named. A request
that waits for a key sweep (see Surface keys) stays pending, and the eye
keeps its old bindings at that frame commit point. The context's own
``C_BIND_COMMIT.EYEe`` reads 1 while a request of its slots is pending.

A pose commit is held back only by a pending binding commit of a slot of
the eye whose shadow ``ENABLE`` or ``MESH`` differs from the active
binding. Such a commit turns a layer on or off or switches its warp mode,
and it must take effect together with the pose. A binding commit that
leaves both fields as they are, for example a buffer swap, holds no pose
commit, so a pose is still taken at the next slice start while another
context swaps its buffers every frame. ``STATUS.BIND_PENDINGe`` reads 1
while such a commit of eye e is pending.

A pose commit requested while ``STATUS.BIND_PENDINGe`` reads 1 is not taken
at a slice start. It is taken at the frame commit point together with the
binding: the engine copies the pose shadow registers there, and the first
group of the new frame is the first to use the new pose and the new
binding. Groups of the old frame issued after that point keep the old
pose. A pose request already pending is held back with it. A frame commit
point that keeps the binding pending for a key sweep takes neither, and
the held pose waits for the frame commit point that takes the binding.
To switch a layer between mesh and homography mode, which moves its
destination rectangle, write the binding and request its commit, then
write the pose and rectangle and request the pose commit while
``STATUS.BIND_PENDINGe`` still reads 1. A pose commit requested after the
bit has fallen is taken at the next slice start. The bit also falls when
the binding commit is dropped, or when the slot's shadow ``ENABLE`` and
``MESH`` are written back to the active values, and a pose request held
back is then taken at the next slice start. ``POSE_COMMIT.EYEe`` reads 1
until the slice start that first uses the requested pose.

An eye whose display is disabled (``CTRL.ENGINE_EN`` or its
``CTRL.EYEe_EN`` clear) reaches no slice start or frame commit point, so its
commit requests stay pending and its writeback jobs render the bindings and
poses active at the time.

A writeback job renders the eye's bindings and poses as they were when the
job started, for the whole job, so a job that spans a frame commit still
captures one frame. You must keep the job's layer buffers and meshes
unchanged until the job completes. The job starts when its first tile is
picked, and the eye's active bindings and poses are copied into a capture
bank in the next cycle, so a binding commit taken in the cycle of the pick
is part of the job's capture. Jobs of one eye that start with no pose commit, binding commit or
``SLOT_OWNER`` change of that eye taken between them share one capture.
Each eye has two capture banks, so jobs of at most two distinct captures
per eye, four in all, run at once. A job that can neither share a capture
nor find a free capture bank of its eye does not start. It waits, issuing
nothing, until every job of a capture has completed or stopped and its last
slot has left the engine. The slot-owner table is not captured, and a job
sees slot owners as they are when each group is issued. A slot that
changes owner while a job runs is cleared in the job's capture as well
(see Slot ownership).

Slot ownership
~~~~~~~~~~~~~~

A write to ``SLOT_OWNER`` that changes the ``VALID`` or ``CTX`` field of a
slot clears that slot. In the cycle after the write completes, the slot's
shadow binding reads its reset values, its active binding is disabled, any
binding commit pending for the slot is dropped, and the slot takes a new
surface key. No quad issued after that cycle uses the slot until its new
owner has written a binding and committed it. Quads already issued complete
with the old binding. A write that leaves a slot's fields unchanged does not
clear it, so you can rewrite the whole table when one slot changes hands.

The clear reaches writeback captures too. In the same cycle, the slot is
disabled in both capture banks of its eye, so a running job issues no
further quad of that layer, and a tile whose vertices are read after the
change reads none for the slot. A job keeps the slot cleared until it
completes, even after the new owner commits a binding, because its
bindings are captured for the whole job. Writeback quads issued before the
change keep the old binding and the mesh rows of their tile entry.

Surface keys
~~~~~~~~~~~~

The texture cache tags its lines with a surface key, which the engine keeps
per slot and which you never see. A slot's key names the slot in bits 7:5
and counts in bits 4:0, so two slots never share a key. The count steps
when the slot changes owner, and when a binding write changes the value
of a field that describes the surface: ``FORMAT``, ``B_BASE``, ``B_CBASE``,
``B_PITCH`` or ``B_SIZE``. It steps at most once between two binding commits
of the slot that are taken. A write that leaves those fields as they were
keeps the key, so a driver that rewrites its bindings every frame keeps its
cache lines.

A step moves the count to the first of the next three values (modulo 32)
that no enabled display binding and no binding in a busy capture of the
slot carries. The two captures of an eye carry at most two values, so one
of the three is always free. A writeback job that keeps its capture for a
long time, for example one whose write responses are held, therefore
never holds back a binding commit of the slot, however often the slot is
rebound.

A key value is used for a new binding only while no cache line and no fill
carries it from an earlier binding. After reset every key is clean. A key
value that a slot takes for the second time or later since reset is first
swept: the engine asks the cache to drop every line of that key and waits
for its answer. The engine sweeps a slot's next key (the value its count
would step to now) ahead, so a sweep normally ends long before it is
needed. A key is never swept while an enabled display binding or a busy
capture carries it. One sweep runs at a time.

A binding commit waits for the sweep of every key it would make active. At a
frame commit point where a requested slot's key is not yet swept, the eye's
request stays pending and the eye keeps its old bindings for that frame.

Lead and underrun recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~

An eye's issued lead is the number of its lines whose quads have been
issued minus the number of lines that its display output has sent
completely. The scheduler issues a row pair for an eye while the issued
lead is below ``LEAD_TARGET`` and at most six, and while the eye's pacing
allows it. Elsewhere in this section, lead means the issued lead.

An eye's output lead is the time before its sink needs the first line that
is not complete in the eye's line buffer, counted in line times of the
sink with blanking included. Lines that are issued but not yet written
never count toward it, because a limited context can hold issued lines for
many line times. The lead floor is two lines of output lead. While an eye
is below it, reads of contexts held by their own limits do not hold that
eye's quads back (see Read queues and Texel cache).

Each display output judges its own eye from registered state and drives
``o_lead_low`` to the cache one cycle later, as follows:

.. list-table::
   :header-rows: 1

   * - Output state
     - ``o_lead_low`` is high while
   * - scanning a frame
     - the line being sent and the next line are not both complete. On a
       frame's last line the next line is line 0 of the next frame, and it
       also counts as complete when the timed vertical blank is at least one
       line time, or when no blank has been timed yet.
   * - before a frame's first beat, ``tready`` low since the last frame
     - the time left in the vertical blank, plus one line time if line 0
       is complete and one more if line 1 is complete too, is under two
       line times. Before a vertical blank has been timed, the flag stays
       low.
   * - before a frame's first beat, ``tready`` raised since the last frame
     - the frame's first two lines are not both complete
   * - before the first beat after reset
     - never
   * - eye disabled (``CTRL.ENGINE_EN`` or ``CTRL.EYEe_EN`` clear)
     - never

The output times the vertical blank as the cycles with ``tready`` low from
the taking of a frame's last beat to the next cycle with ``tready`` high,
and the line time as the cycles between the ends of two consecutive lines
of one frame. The time left in the blank is the last timed blank minus the
cycles with ``tready`` low since the frame's last beat, and none is left
once the sink has raised ``tready`` for the first beat. The first frame
after reset raises no flag before its first beat, because its scan waits
for its first lines with no deadline (see Display outputs).

The slot path can issue homography groups three times faster than the
filter drains their quads, so the scheduler paces each eye in output
quads. An eye's backlog is the number of its live display quads that the
walker has generated and whose group's last slot has not yet retired.

.. list-table::
   :header-rows: 1

   * - Row pair
     - Starts only while
   * - first of a frame
     - the backlog is zero
   * - first of a slice
     - the backlog is at most 96 quads
   * - any other
     - the backlog plus the row pair's ``width`` / 2 quads is at most 1536

The first slot of a slice latches its pose, and its first pixel must reach
the line FIFO within 300 cycles of that slot's issue. Both eyes share the
filter's one quad per clock, so the eye's 96 quads leave within about 192
cycles at worst, and the rest is left for the slot path. A frame's first
row pair waits until every group of the eye's previous frame has retired.
The sharpen cannot take its quads before the last row of that frame anyway,
and that row can still be waiting for fills when the cache was cold, so a
slot issued earlier would only latch an older pose. The limit on any
other row pair keeps an eye from filling the filter's queues with more than
about one and a half row pairs of the widest panel. While an eye waits,
the walker serves the other eye or writeback work. A row pair that is
skipped is never held by pacing.

An eye that runs late skips forward by whole row pairs to the first row
pair that can still reach the line FIFO before the sink scans it. The
scheduler judges this at the engine's own rate, from what the output has
received, with the terms below.

.. list-table::
   :header-rows: 1

   * - Term
     - Value
   * - C
     - lines that the eye's output has sent completely, so the next row pair
       starts at line C + lead
   * - B
     - live display quads of the eye that the walker has generated and whose
       beat the output has not yet taken from the sharpen (written into the
       line FIFO or dropped as late)
   * - T
     - cycles between the output's last two line ends, at most 65535, and
       65535 until two lines have ended after reset
   * - S
     - cycles since the output's last line end, at most T

The next row pair can reach the line FIFO in time when

  2 x B + 128 <= lead x T - S

The filter hands on one quad per clock for both eyes, so the quads ahead of
the row pair reach the line FIFO at about two cycles each, and the row
pair's first quad then takes 128 cycles from the walker to the line FIFO.
The right side is the time before the sink starts the row pair's first
line. A backlog that builds up behind a stall therefore does not make the
eye skip while the engine can still deliver it ahead of the sink. The terms
are sampled five cycles before the decision. A lead of 0 or less never meets
the estimate, and it is judged at once from the current lead.

When the next row pair does not meet the estimate and may be skipped, the
scheduler skips it. It issues no group for it and counts its two lines as
issued, so the lead grows by two. The eye then issues nothing for five
cycles, until the estimate for the following row pair is ready. A row pair
is not skipped within five cycles of the eye's previous grant either. The skip
ends at the first row pair that meets the estimate or may not be skipped,
and that row pair is issued under the lead and pacing rules above.
Skipping does not wait for ``LEAD_TARGET`` or pacing, but it happens only
while ``CTRL.ENGINE_EN`` and the eye's enable are set. These row pairs are
never skipped:

* The first row pair of a slice, and so of a frame. It latches the slice's
  pose, takes a pending pose commit and uses the mesh rows of the slice's
  prefetch, so a skip stops there and the row pair is issued even when it
  is late.
* The last row pair of a frame, which carries the frame end. A skip never
  crosses into the next frame.
* Any row pair of a frame before the output has sent the frame's first
  line. Until then the output may still wait for the frame's first lines
  (see Display outputs), and the sink's line time includes the vertical
  blank.

A skip therefore covers 1 to 7 row pairs. The first slot of the first group
issued after it carries that number in its skip count, and every other slot
carries 0. The count travels with the quad through the filter to the
sharpen and the output. The sharpen ends the row pair before the skip and
starts the one after it as at the edges of a frame (see Sharpen). The
output receives no pixels for the skipped lines. It places every row by its
line number, so later rows land on their own lines, and it sends each
skipped line as fill, every beat counted in ``UNDERRUN_CNTe``. A steady read
shortfall therefore fills whole lines, and the lines after them are on
time.

Skipping bounds the recovery from a stall. After a stall ends, the first row
pair issued that is not a slice's first has a lead of -1 or more. The output
fills no line that starts more than 2 + k lines after the stall ends, where
k is the number of slice starts that the sink passed during the stall,
provided the eye issues a row pair in less than one line time of the sink
and its quads reach the output within one line time. From there the lead grows by
2 - 2 x Tpair / Tline lines per row pair, where Tpair is the time to issue a
row pair and Tline the sink's line time.

Mesh fetch
~~~~~~~~~~

A layer is in mesh mode when its slot has a valid owner and its binding
has ``ENABLE`` and ``MESH`` set. Only the mesh of a layer in mesh mode is
read. Mesh reads go out in the owner's context, with its stream ID and
protection and within its token bucket and outstanding cap, as INCR bursts
of up to 16 beats. A beat carries exactly one vertex, and no burst crosses
a 4 KB boundary.

For display work, slice j uses vertex rows j and j + 1. Both rows of every
layer in mesh mode are in the vertex buffer before the first quad of the
slice is issued, read with the bindings that the slice uses. The rows of
slice 0 are read at the frame commit point. The rows of slice j + 1 are
read while slice j runs, once the first quad of slice j has been issued,
so a slice does not wait for its mesh when memory keeps up.

Row j + 1 of a layer, read for slice j, is kept for slice j + 1 of the same
frame, and only row j + 2 is read for it. Each vertex row is therefore read
once per frame and layer. A layer reads both rows for slice j + 1 again in
these cases:

- its rows were not read for slice j, because its owner was halted or being
  reset or no layer of the eye was in mesh mode,
- a read of its rows for slice j was answered with SLVERR or DECERR,
- its owner was halted or being reset, or its slot had no valid owner, at
  any time after its rows for slice j were read.

A row read again never overwrites the kept copy, which quads of slice j may
still be sampling. Slice 0 always reads both rows.

Each context has at most 2 mesh reads outstanding, display and writeback
reads together. Together with the cache's 256 waiting reads and a ring's
one, they fit the read master's queue of 259, so a mesh read is never
refused for a full queue. The layers of the two eyes' slices and of the
writeback tile are read side by side, each layer taking the next burst in
turn, so a context held by its bucket or outstanding cap delays only the
slices and tiles that use its own layers, and never the other layers of
the same slice. Note that the limit makes a context that owns several
layers in mesh mode read their rows one pair of bursts at a time. A row of a panel
2160 pixels wide is 9 bursts, so 4 such layers of one context need about 18
memory round trips for a slice and 36 for slice 0.

For writeback work at scale 1/2^k, the tile at tile coordinates (tx, ty)
uses vertex columns tx << k to min((tx << k) + 2^k, width / 16) and rows
ty << k to min((ty << k) + 2^k, height / 16). These vertices of every
layer of the eye that is in mesh mode are read in the job's context before
the tile's first group is issued, and they are kept in one of two tile
entries of the vertex buffer. Each entry holds the vertices of one tile of
one job for all four layers. The scheduler fetches a tile's vertices even
when no layer of its eye is in mesh mode, in which case no read is made
and the entry is ready within a few cycles.

The scheduler follows the context that holds the writeback turn. It
fetches that context's current tile first, and then its next tile in walk
order into the other entry, so the reads of one tile normally overlap the
issue of the tile before it. An entry is given to a new tile only when no
group of its old tile is left between the walker and the mesh stage, and
never while its reads are outstanding. A tile that still has its vertices
in an entry is not read again, whether it resumes after a row pair, after
another context's tile, or after a frame commit point, because the job's
bindings are captured for the whole job.

A writeback group is generated only while the vertices of its tile are in
an entry. A context whose tile waits for its vertices keeps the writeback
turn while it has a positive deficit, and the walker issues no writeback
group meanwhile, but due row pairs are served at every step. The slot path
therefore never waits for a vertex read of a writeback tile, and a display
slot never waits behind one.

A writeback tile's reads take at most one of its context's two mesh reads,
so a display slice whose layers that context owns always finds the other
one. A context held by its own bucket or cap therefore delays only its own
tiles and its own layers' slices. The engine keeps 16 mesh reads in
flight, two for each context.

A tile entry is dropped, and its tile read again when it is next due, in
these cases:

- the job's context halts or starts a context reset, or its job ends,
- a slot of the job's eye changes owner.

When a tile's read fails, or its context halts or is reset while the tile
is read, the quads of the layers concerned that use that entry are
completed with the fill colour, as for display work below. A dropped entry
that is still read by queued quads keeps its vertices until they have left
the mesh stage.

The mesh base is 64-byte aligned because ``B_MESH_LO`` bits 5:0 are not
stored. Vertex addresses are computed modulo 2^40 and are not checked
against any range. A mesh read answered with SLVERR or DECERR faults the
owner as a texel read does, with fault code 1 or 2 and the burst's start
address in ``C_FAULT_ADDR``. The quads of that layer that use the failed
rows, in that slice or tile, are completed with the owner's fill colour,
including those issued before the halt takes effect. A layer in mesh mode
whose owner is halted or being reset when its rows are due is not read,
and its quads in that slice or tile also get the fill colour. The same
holds when the owner is halted or reset while the rows of that slice or
tile are read, from the start of its reads until the last of them has
returned. Reads not yet issued are then dropped, and the responses still
due are not used.

A quad of a layer in mesh mode that was issued before its slot was cleared
by an owner change is sampled at the positions of the old binding's mesh,
from the rows read for its slice or tile, as any other quad issued before
the change completes with the old binding. A slice whose rows are read
after the change reads none for the cleared slot.

Contexts
--------

There are eight contexts. A context is opened by setting ``C_CTRL.OPEN``
after its policy is written. Clear ``C_CTRL.OPEN`` only while the context
owns no slot and has no job queued or running, for example after a context
reset. Its class (real-time or best-effort), DRR weight, way mask, read
rate and bucket depth, outstanding cap, MSHR cap, stream ID, protection,
fill colour and watchdog are in its page.

Every read carries its owner's stream ID on ``o_aruser`` and its
protection on ``o_arprot``. The owner of a texel or mesh read is the
context that owns the layer slot for display work, and the job's context
for writeback work. The owner of a descriptor read is the ring's context.
Every write carries the job context's stream ID on ``o_awuser`` and its
protection on ``o_awprot``. A context is secure when its protection has
bit 1 clear.

Each context's reads are limited by a token bucket in bytes, refilled
every microsecond (``CYCLES_PER_US`` cycles) by ``C_RATE.RATE`` bytes up to
``C_RATE.DEPTH`` bytes, and by ``C_CAP.OUT_CAP`` reads outstanding. A read
is issued only when the bucket holds at least its bytes. A rate of zero
disables the bucket. Buckets are empty after reset. Below 255,
``OUT_CAP`` is a cap, and at no time does the context have more than
``OUT_CAP`` reads outstanding. An ``OUT_CAP`` of 255 sets no cap. The
context's reads are then bounded by their sources only, which are its
misses (two reads each, 256 with all 128 MSHRs), two mesh reads and one
descriptor read, so it has at most 259 reads outstanding. A context whose
``MSHR_CAP`` allows more than 127 misses therefore needs ``OUT_CAP`` 255,
or its last fills wait on its own cap and it is flagged limited.

``C_CAP`` resets to ``OUT_CAP`` 255 and 128 misses, so a real-time
context that you open without writing ``C_CAP`` can keep every MSHR busy
with two reads each, which a base layer of both panels at the reference
load needs. A best-effort context opened the same way is still bounded by
the rules that hold whatever its caps are. It reads on its reserved ID
only, which carries at most 64 reads, and best-effort contexts together
hold at most ``BE_MSHR_MAX`` misses. Write smaller caps to share the
best-effort MSHRs between several best-effort contexts, or to bound a
real-time context that the others must not wait for (see Read queues).

Read IDs
~~~~~~~~

ID c (0 to 7) is reserved for context c and is never lent. IDs 8 to 15
are lent to real-time contexts only. While an ID has reads outstanding it
carries reads of one context only, so a read that never returns stalls only
its own context, and a context that becomes active can always send on its
reserved ID. Each ID holds at most 64 reads outstanding. A real-time
context sends each read on whichever ID it may use has the fewest reads
outstanding, and a tie goes to the lower ID. The IDs it may use are its
reserved ID, the lendable IDs that are already its own and, while it holds
fewer lendable IDs than its share, the idle ones. A best-effort context
uses its reserved ID only. A context holds an ID while the ID has reads of
that context outstanding.

The lendable IDs are shared by demand. A real-time context's demand is the
number of its reads waiting in its queue plus its reads outstanding, and
the context is active while its demand is not zero. With n active
real-time contexts, each keeps one lendable ID and the 8 - n spare ones are
split in proportion to demand. The share of active context c is
``1 + floor((8 - n) * demand[c] / total)``, where ``total`` is the demand
of all active contexts, and the spare IDs that rounding down leaves go to
the active context of largest demand (the lowest-numbered one on a tie).
The shares add up to exactly eight while any real-time context is active.
An inactive or best-effort context has a share of zero and holds no
lendable ID. For example, two active contexts of demand 3:1 get shares of
6 and 2, and five of equal demand get shares of 4, 1, 1, 1 and 1.

The shares are computed in five registered stages, with a multiply by the
spare count and compares against multiples of the total instead of a
divider. The share used in cycle t therefore follows the demand and
configuration of cycle t - 5.

A context that holds more lendable IDs than its share, because its share
fell, takes no idle lendable ID until it is back within its share.
Meanwhile it sends its reads on its reserved ID and on the lowest-numbered
lendable IDs that it held in the cycle before, as many as its share, and
sends nothing on its other lendable IDs, so these drain.

A real-time context is starved while it has a read waiting, its reserved
ID has a read outstanding and it holds no lendable ID. The starved flags
are registered, and while any flag is set no share of a context that is not
starved rises above its share of the cycle before. A context that became
active meanwhile and is not starved therefore keeps a share of zero, and
sends on its reserved ID, until the flag clears or it is starved itself.

The shares of the others add up to at most seven while a context is
starved, and they can only fall, so the contexts over their shares only
drain and the others stop at their shares. An ID beyond a share frees once
the memory returns the reads on it, at most 64, and after at most eight
such IDs have freed, a lendable ID stays idle for the starved context,
which takes it with its next read. A context that becomes active can
therefore send on its reserved ID at once. It waits for its first lendable
ID at most the five cycles of the share stages, plus the time in which the
memory returns the reads of eight lendable IDs one after the other.

Read queues
~~~~~~~~~~~

The read master keeps a queue of waiting reads for each context. A queue
holds 259 reads, three at its head and 256 behind them in RAM, which is two
reads for each of the cache's 128 MSHRs. The read master takes at most one
client request per cycle, round robin over the clients, and refuses a
request only while the queue of the context it names is full. A context
whose bucket is empty or whose cap is reached holds only its own reads, and
a client whose request is refused holds only the requests behind it. The
cache never has more than 256 reads waiting and a ring has at most one
descriptor read waiting, so neither is refused for a full queue.

``o_ctx_limited[c]`` of the read master is registered. It is high while the
read at the head of context c's queue waits on that context's own bucket or
outstanding cap, one cycle after the condition. For a real-time context it
is also high while that read waits because every ID the context may use
(its reserved ID and the lendable IDs within its share) holds 64 reads.
Such a context is held by its own reads as much as by its cap. A context
whose share is one has two IDs, which carry less than a base layer needs.
``o_ctx_held[c]`` and ``o_ctx_bucket_held[c]`` are registered in the same
way. ``o_ctx_held[c]`` is high only while that read waits on the context's
own bucket or outstanding cap, and ``o_ctx_bucket_held[c]`` only while it
waits on the context's bucket.

Each context, real-time or best-effort, holds at most ``C_CAP.MSHR_CAP``
cache misses at once, and best-effort contexts together hold at most
``BE_MSHR_MAX``. A real-time context that is limited (see Texel cache)
takes a miss only while at least 16 of the 128 MSHRs stay free after
it. The last 16 are kept for real-time contexts that are not
limited, so limited contexts cannot starve an unlimited one whose passes
the lead floor does not release.

A real-time context whose reads wait on its own bucket takes no miss,
because its fill would only wait behind those reads while the other
display contexts need the MSHR. From the cycle after ``o_ctx_bucket_held``
rises until it has been low for 64 cycles in a row, the context takes a
miss only while ``o_ctx_rd_ok`` is high for it. The read master drives
``o_ctx_rd_ok[c]`` high while context c has no read waiting, its bucket
holds the 64 bytes of a fill (or its rate is zero) and its ``OUT_CAP``
leaves room for both reads of a fill. The 64 cycles cover the few cycles
in which the bucket lets one read go and the flag falls. A real-time
context whose reads wait on its ``OUT_CAP`` alone keeps taking misses,
because its waiting reads go out as its own earlier reads return. It
stays off the last 16 MSHRs as above.

A real-time context whose reads are held by its own bucket or cap must not
make another context's display underrun. When an eye's output lead falls
below the lead floor of two lines (see Lead and underrun recovery), slots
of that eye that wait on reads of a context over its own limits (its
bucket, its ``OUT_CAP``, or an ``MSHR_CAP`` below 128) are completed with
that context's fill colour. A context that waits only on the MSHRs or read
IDs that it shares with others is not over its own limits. A real-time
slot of a context over its own limits that holds the cache's shared
compare stage is completed the same way while either eye is below the
floor.

Reference configuration
~~~~~~~~~~~~~~~~~~~~~~~

The reference load of target 1 is two 2160 x 2160 panels at 120 Hz. Each
eye has an RGB10A2 eye buffer at 1.3 texels per output pixel in layer 0,
owned by context 0, under an RGBA8 quad at 1.0 texel per output pixel over
the middle half of the panel in layer 1, owned by context 1. Both are
turned by up to 10 degrees. Best-effort contexts 4, 5 and 6 write back
full frames beside them. Program the contexts for this load as follows.

.. list-table::
   :header-rows: 1

   * - Context
     - Owns
     - ``WAY_MASK``
     - ``MSHR_CAP``
     - ``OUT_CAP``
   * - 0
     - eye buffers of both eyes
     - 0x1F (ways 0 to 4)
     - 128
     - 255 (no cap)
   * - 1
     - quads of both eyes
     - 0xE0 (ways 5 to 7)
     - 96
     - 192
   * - 4, 5, 6
     - writeback jobs
     - 0xC0 (ways 6 and 7)
     - 8 each
     - 16 each

``BE_MSHR_MAX`` is 16.

The way masks follow the lines that each layer carries from one row pair
to the next. At 10 degrees a row pair of one eye touches 841 lines of the
eye buffer, and the next row pair uses 488 of them again. Both eyes
therefore carry 976 lines, which fill four of the 256-line ways, and the
fifth way takes the new lines of the row pair being filled. A row pair of
the quad touches 364 lines and carries 228, so both eyes carry 456 lines
in two ways, and the third way, shared with the writeback contexts, takes
the new ones.

The compare stage takes the passes of both eyes and both display contexts
in one order, so a display context's own ``MSHR_CAP`` does not keep MSHRs
for the other. While the pass at the head waits on its context's cap, the
passes behind it wait too and the free MSHRs stay idle. Context 0
therefore may hold all 128 MSHRs, and its ``OUT_CAP`` of 255 sets no read
cap, because 128 fills need 256 reads and any lower cap would hold its
last fills and flag it limited. With a cap of 112, ``top_target1_short``
measured context 0 at its cap in 121,923 cycles of the lookup and at 100.2
MSHRs on average, so its load is above any cap short of 128. With context 0
at 128, context 1 reached caps of 48 and 64, and without a cap it held 20.2
MSHRs on average and 95 at most, so its caps are 96 and 192. Context 1 is
not starved by context 0, because its passes take MSHRs in the same order
as context 0's, and a limited context leaves the last 16 free MSHRs to
contexts that are not limited. ``BE_MSHR_MAX`` keeps 112 MSHRs for the
display. The display may hold all 128, so a writeback context takes a
miss only when the display leaves one free.

Texel cache
~~~~~~~~~~~

The texel cache holds lines of 8 x 2 texels of a 32-bit plane, or 16 x 2
samples of a luma plane, in 16 banks of 16 sets of 8 ways. Texel (i, j)
lies in tile (tx, ty) with tx = i >> 3 (i >> 4 for luma) and ty = j >> 1.
The tile's bank and set are

.. code-block:: none

   bank = {tx[1:0], ty[1:0]}
   set  = tx[5:2] ^ {ty[3:2], ty[5:4]} ^ {1'b0, tx[8:6]} ^ ty[9:6] ^ {3'b000, ty[10]}
          ^ key[3:0] ^ key[7:4] ^ {3'b000, plane}

where key is the binding's surface key and plane is 1 for a chroma plane.
Every tile-coordinate bit takes part, so a small layer spreads over every
set. For one ty, the 16 tiles of a bank between two multiples of 64 in tx
take 16 different sets, so one tile row of a wide layer spreads over 64
sets of its four banks. The two halves of ty[5:2] are swapped before they
are folded in. A turned layer climbs a fraction of a tile row for every
tile across, and without the swap the tiles of one row pair of a bank
fall into a few sets, which then hold more lines carried to the next row
pair than they have ways. A context allocates only in the ways of its
``WAY_MASK``.

A slot carries 12 samples. In a group slot, sample i is pixel i of the
group. In a quad slot, sample 3p + c is channel c of pixel p of the slot's
quad, which is pixel 4 x quad + p of the group. A sample whose pixel is
clear in the slot's mask reads nothing, and its four taps are zero. Its
weights and its border and outside flags are returned as usual.

A slot is looked up in passes, each taking at most one line per bank.
Looked-up passes wait in reorder queues until their lines are valid. Each
eye has its own queue of 512 passes. Each best-effort context has its own
queue of 64 passes, a fixed eighth of a best-effort pool of 512, so one
best-effort context never waits behind another.

The output takes one pass per cycle. A display pass leaves as soon as it
is at the head of its eye's queue and its lines are valid or released,
alternating between the eyes when both are ready. The output assembles the
slot, and the filter collects the group, of each eye and of the
best-effort stream on their own, so the eyes interleave at any pass and
neither eye waits at the output on a line that only the other one needs.
A pass reads the data banks and releases its pins in the cycle after it
leaves its queue, and its texels join the slot in the cycle after the read.
A pass leaves its queue at the earliest in the cycle after its last line
became valid.
In a cycle with no display pass ready, the output continues the
best-effort group that has started, or starts one, round robin over the
contexts. A best-effort group starts only once every pass of it is queued
and every line that those passes use is valid, and best-effort groups go
out one at a time. Its passes are then all ready, so the best-effort stream
never waits on a retry, bucket or fill, and display passes may go out
between them. A halted context's passes leave as fill, so a best-effort
group that has started always completes, with fill slots after a stop,
fault or context reset.

A best-effort group can need more lines of one set than its context's way
mask holds, for example a writeback group at scale 1/8 over three layers
with a two-way mask. It could then never be queued whole. When a pass of a
best-effort context finds every way of a set pinned, the output stages
that context's oldest group instead. In cycles that no other group uses, it
takes the group's passes from the queue as their lines become valid,
assembles the slots in a staging region of 32 slots and releases their
pins. Once the last slot is staged, the group goes out from the region in
a cycle with no display pass ready and no other best-effort group started.
The region sends one slot per cycle while the output FIFO has room, and no
pass leaves the queues until the region is empty. The staging buffer has
two regions. Groups staged because a set was full take one region at a
time, and the other region is kept for a group set aside (below).

Among best-effort contexts whose ``WAY_MASK`` values share a way, one group
at a time can be partly queued, which means that some of its passes are
queued and its last pass is not. While such a group exists, a pass of
another of these contexts that would start or continue a group takes no
line and parks in its retry buffer. That buffer is looked up again only
once the partly queued group has its last pass queued or staged, or its
context is halted or being reset, or the group is set aside. A group of a
single pass is not held. The partly queued group then waits only on whole
groups, display passes and its own pins, which staging frees, so every
best-effort group completes with its own texels however long display
passes keep the shared ways. Contexts whose way masks share no way never
hold each other in this way, so you can give best-effort contexts disjoint
way masks to let their groups be queued side by side.

A partly queued group whose context has spent 64 cycles in all on its own
limits (``i_ctx_rd_ok`` low, its ``MSHR_CAP`` reached or its queue full)
is set aside. The count runs while the group is partly queued and is not
reset when a limit lifts, because a bucket lets a fill go now and then.
The group keeps the staging region that it was staged in, or takes the
other region, and from then on it holds no other context. Its passes are
staged as their lines become valid, so it keeps pins only on the lines of
its own fills still pending, and the region stays with the context until
the group's last pass is queued. One group at a time is set aside. A
second context held by its own limits in the same way goes on holding
the contexts on its shared ways until the region is free. So one
best-effort context waits on another's bucket, caps or outstanding reads
for at most 64 limited cycles of each group while no second context is
held that way, apart from sets in which every way is pinned by those
pending fills.

When a line is replaced, an invalid way goes first, then the least recently
used way that no next row pair is predicted to use. The prediction moves
every sample of the slot by the step of two rows, which is twice the step
from pixel 0 to pixel 2 at the full precision of ``(u, v)``, taken in
green for a quad slot and in the middle quad for a group slot. The four
taps of the moved sample are found as for the sample itself, without
clamping, and a line of the pass is predicted when a moved tap lands in
it while the same tap of the unmoved sample is needed. A sample moved by
a step rounded to whole texels can land one texel off, on a line that the
next row pair never reads. Each line records the prediction
of the last pass that used it, with that pass's eye, its class and bit 1
of its ``y``. A display pass keeps a line predicted when an earlier pass
of the same eye predicted it on the same row pair, because the last pass
to touch a line is often the neighbour of the pass that reads it again.
A display line stays predicted while the latest display pass of its eye
in the compare stage is on the recorded row pair or the next one. When a
display pass of the eye reaches the compare stage one row pair further
on, the eye's lines two row pairs behind it lose their prediction. When
it reaches the compare stage on any other row pair (the first of a frame,
or one after skipped row pairs), every display line of that eye loses it.
Either loss takes effect after the pass's first compare cycle, so the
victims of that cycle are still chosen by the earlier predictions. No
display line keeps a prediction
from an earlier frame, so stale lines are replaced least recently used
first, ahead of every predicted line.

When every way that may be replaced is predicted, a best-effort line goes
first, least recently used first. Display lines follow, most recently used
first, and for a display pass the lines of its own eye go ahead of the
other eye's. The least recently used of these lines is the one that its
eye needs soonest, so least-recently-used order would replace each of them
just before its reuse. The other eye's lines go last because, while one
eye works through a row pair, the other eye's next row pair is due no
later than its own.

Every MSHR can hold a miss of any bank. The 128 MSHRs are offered in
eight groups of 16, each group offering its lowest free MSHR, so the
compare stage takes at most eight misses per cycle, lowest bank first. A
pass with more misses takes the rest in the following cycles. The compare
stage keeps a mask of the banks that the pass has taken (hit or miss) and
looks up only the others, so a line that the pass allocated in an earlier
cycle is not taken again as a secondary miss. Every line of a pass holds
exactly one pin for it, released when the pass leaves its queue.

The MSHRs send their reads to the read master at most one per cycle, round
robin over the MSHRs. An MSHR sends both reads of its line before the turn
passes on, so the second read of a fill never waits behind the first reads
of later fills.

A real-time pass that cannot take a line (no MSHR offered, its context at
``MSHR_CAP``, its context limited with 16 or fewer MSHRs free, its context
held by its bucket with ``i_ctx_rd_ok`` low, or no way to replace) waits in
the compare stage. The ways it lacks can be pinned by
best-effort groups whose later passes wait in their retry buffers, and
those passes are looked up only in the compare stage. So when a real-time
pass found no way to replace in its previous compare cycle and a retry
waits, the pass steps aside for one retry. It keeps the lines it has taken
and their pins, and it comes back in the next cycle and reads the tags
again. New passes wait behind it meanwhile.
A best-effort pass instead leaves the lookup for its context's retry
buffer when, in its first compare cycle, any of its lines cannot be taken
(no MSHR, a cap, ``i_ctx_rd_ok`` low, no way to replace), its queue is
full or another context on a shared way has a group partly queued that
is not set aside. The
misses it could take keep their MSHRs, but it holds no pin.
While a context's retry buffer holds a pass, every later pass of that
context goes into the buffer behind it without a lookup, so the
context's order is kept. The oldest pass of a buffer is looked up again
once its context has room (below both MSHR caps, read permission high,
queue room and no partly queued group of another context on a shared
way that is not set aside) or is halted. A retry takes the compare stage in a cycle
in which no new pass waits, when no retry has taken it in the seven
cycles before, or when a real-time pass steps aside for it, so retries
take at most one compare cycle in eight from the eyes, apart from the
cycles of a real-time pass that finds no way. Each retry buffer holds 64
passes. A best-effort pass enters the compare stage only while its buffer
has room for two more passes, so it can always leave in its first cycle.
Otherwise it waits in front of the compare stage, and the passes behind it
wait too.

The cache takes the lead floor and the surface-key sweep on these
internal ports:

.. list-table::
   :header-rows: 1

   * - Port
     - From or to
     - Meaning
   * - ``i_lead_low`` [1:0]
     - display outputs ``o_lead_low``
     - eye e is below the lead floor of two lines of output lead (see Lead
       and underrun recovery)
   * - ``i_ctx_limited`` [7:0]
     - read master ``o_ctx_limited``
     - context c has a read waiting that its bucket, ``OUT_CAP`` or, for a
       real-time context, its full ID lists hold
   * - ``i_ctx_held`` [7:0]
     - read master ``o_ctx_held``
     - context c has a read waiting that its bucket or ``OUT_CAP`` holds
   * - ``i_ctx_bucket_held`` [7:0]
     - read master ``o_ctx_bucket_held``
     - context c has a read waiting that its bucket holds
   * - ``i_ctx_rd_ok`` [7:0]
     - read master ``o_ctx_rd_ok``
     - context c has no read waiting, and its bucket and ``OUT_CAP`` allow
       the two reads of a fill
   * - ``i_sweep_valid``, ``i_sweep_key`` [7:0]
     - register file
     - sweep request for a surface key
   * - ``o_sweep_ready``
     - register file
     - high while no sweep runs, so the request is taken in that cycle
   * - ``o_sweep_done``
     - register file
     - one-cycle pulse when the sweep is complete

A context is limited while ``i_ctx_limited`` is high for it or it holds
``MSHR_CAP`` misses, and the MSHR reserve applies to limited contexts. A
context is held while ``i_ctx_held`` is high for it, or while it holds
``MSHR_CAP`` misses with an ``MSHR_CAP`` below 128. Only held contexts are
released below the lead floor. A pass at the head of an eye's queue that
waits on a line of a held context is released while ``i_lead_low`` is high
for that eye. A real-time pass in the compare stage whose held context
cannot take all its lines is released while ``i_lead_low`` is high for
either eye, whichever eye the pass belongs to, because the passes of both
eyes wait behind it in that stage. A released pass completes as fill with
the ``released`` bit set, as the passes of a halted context do, so the
filter shows the context's fill colour. Their lines keep filling and stay
in the cache. Best-effort passes are not affected.

For the MSHR reserve, a context also counts as limited until
``i_ctx_limited`` has been low for 64 cycles in a row. The read master
lowers the flag for a few cycles whenever the bucket lets one read go, and
a pass waiting at the reserve would otherwise take all its misses in those
cycles.

A sweep removes a surface key from the cache, so that the key can be given
to a new binding. You must request it only for a key that no binding bank
holds. From the request on, every line with that key in its tag (of any
context) becomes invalid as soon as it is valid and has no pin. Passes
already in the lookup can still hit and allocate such lines, which then
follow the same rule. ``o_sweep_done`` pulses once no line holds the key
in any state, no pass carrying the key is in the line selection or the
compare stage, and every pass that was in a retry buffer at the request,
or parked there later with the key, has left it. Only then may the key
be reused. One sweep runs at a time.

Fills in flight
~~~~~~~~~~~~~~~

The rows that the quad layer crosses set the number of MSHRs the display
needs. In those rows both eyes scan 2.59 pixels per clock. With an RGB10A2
eye buffer at 1.14 texels per pixel in each direction and a quad layer over
the middle half of each row, both turned 10 degrees, a group costs 1.5
slots, so the display needs 0.324 slots per clock. The ``tcache_rate`` test
runs these rows with read latencies uniform in 150 to 400 cycles, reads on
in-order IDs as the read master assigns them, and every MSHR free for the
display. It measures the figures below. The columns marked before were
measured with a prediction that moved each tap by the step rounded to
whole texels. With the earlier set hash and a prediction that shifted the
bounding box of the pass's taps by the truncated step, the rows filled
1.26 and 1.28 times per line at 0.338 and 0.331 display slots per clock.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Least loaded ID
     - ID idle longest
     - Least loaded ID, before
     - ID idle longest, before
   * - display slots per clock
     - 0.404
     - 0.392
     - 0.389
     - 0.374
   * - compare-stage cycles waiting for an MSHR
     - 59%
     - 60%
     - 60%
     - 62%
   * - fills per clock
     - 0.388
     - 0.388
     - 0.389
     - 0.388
   * - fills per line filled
     - 1.07
     - 1.09
     - 1.12
     - 1.15
   * - refetches of a line filled earlier in the run
     - 643
     - 834
     - 1,009
     - 1,292
   * - of these, replaced while predicted unused
     - 0
     - 0
     - 11
     - 13
   * - of these, replaced while predicted for a next row pair
     - 643
     - 834
     - 998
     - 1,279
   * - read latency, mean (cycles)
     - 278
     - 278
     - 278
     - 278
   * - fill latency from MSHR to valid line, mean and 99th percentile
     - 328, 418
     - 328, 416
     - 327, 414
     - 328, 417
   * - MSHRs busy, mean (all display)
     - 127.2
     - 127.3
     - 127.2
     - 127.3

A fill is two reads, so it takes the later of two latencies, about 50
cycles above the mean read. The ID choice changes neither latency. Every
refetch comes in the eye's next row pair after the line's last use. At
the display's 0.324 slots per clock the rows need about 0.31 fills per
clock at 1.07 fills per line, so about 100 fills in flight at 328 cycles.
Filled once each, the rows would need about 95 fills in flight. The rows
fill 1.07 and 1.09 times per line, within the 1.10 required. Every
remaining refetch is a line that was predicted but replaced because its
set held more predicted lines than free ways, and 8% of them follow a
replacement by the other eye.
Best-effort misses get the MSHRs that these rows leave, and a best-effort
pass takes its misses over several passes.

A line of 16 x 1 texels (32 x 1 luma samples), contiguous in memory and
filled by one 64-byte burst, was built and measured against the 8 x 2
line in the same rows, with the earlier set hash and prediction. Its
banks were {tx[0], ty[2:0]}, so every slot of these rows still took one
pass. It shortens a fill by 39 cycles but
refetches nearly twice as many lines, mostly lines that the next-row
prediction had marked unused, so the display gets fewer slots per clock.
Lines therefore stay 8 x 2 and a fill stays two reads.

.. list-table::
   :header-rows: 1

   * - ``tcache_rate``, least loaded ID
     - 8 x 2 lines
     - 16 x 1 lines
   * - display slots per clock (0.324 needed)
     - 0.338
     - 0.311
   * - fills per clock
     - 0.388
     - 0.441
   * - fills per line filled
     - 1.26
     - 1.49
   * - refetches of a line filled earlier in the run
     - 2,349
     - 4,561
   * - fill latency, mean and 99th percentile (cycles)
     - 328, 417
     - 289, 418

Descriptor rings
~~~~~~~~~~~~~~~~

A ring has 2^``RING_SIZE`` entries of 64 bytes at ``RING_BASE``. Software
writes descriptors, then writes the new producer index to ``RING_PROD``
(the doorbell). The engine fetches and runs jobs in ring order, one at a
time per context, and advances ``RING_CONS`` when a job completes, raising
``C_IRQ_STATUS.JOB_DONE``. Indices count modulo 2^16 and the entry of
index k is at RING_BASE + (k mod 2^RING_SIZE) x 64.

.. list-table:: Descriptor
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - kind, 1 = WRITEBACK
   * - 0
     - 8
     - eye
   * - 0
     - 11:10
     - scale, 0 = 1, 1 = 1/2, 2 = 1/4, 3 = 1/8
   * - 0
     - 14:12
     - format, 0 = RGBA8, 1 = RGB10A2
   * - 0
     - 31:16
     - tag
   * - 1
     - 31:0
     - destination address bits 31:0
   * - 2
     - 7:0
     - destination address bits 39:32
   * - 3
     - 23:0
     - destination pitch in bytes
   * - 4 to 15
     -
     - reserved, zero

A descriptor error is raised for an unknown kind, a set reserved bit
(word 0 bits 9 and 15, word 2 bits 31:8, word 3 bits 31:24, words 4 to
15), a format above 1, a destination address or pitch that is not a
multiple of 64, or a pitch smaller than 4 x (``width`` >> scale). A read
error on the descriptor fetch is a read fault.

A writeback job renders the eye's composition at the given scale,
(``width`` >> scale) by (``height`` >> scale) pixels, into the destination
in tiles of 16 x 16 pixels, in tile raster order. Each tile row is one
64-byte write burst. Pixels outside the image are not written (their
strobes are low). RGBA8 writes each 10-bit channel's top 8 bits and alpha
255, RGB10A2 writes the channels and alpha 3. When the job's context is not
secure, a protected pixel is written black: its colour channels are zero
and its alpha is 255 (RGBA8) or 3 (RGB10A2). A secure context's job writes
protected pixels as they are.

The job completes once the last write response of its image has returned,
provided every response of the job was OKAY. ``RING_CONS`` then
advances and ``C_IRQ_STATUS.JOB_DONE`` is set. A write response of SLVERR
or DECERR faults the job's context instead (see Faults), and the job never
completes: ``RING_CONS`` stays at the job's index and ``JOB_DONE`` is not
raised. Jobs of other contexts carry on.

From the cycle a context halts, for any fault, no write address of its job
is issued. Rows of the job that have not been addressed are dropped, the
data of every burst whose address went out is still sent, and the
responses of those bursts are taken whenever they return. A halted
context's writes therefore never hold back the display outputs or another
context's writes.

Writeback jobs run in the quad slots that display work leaves free. Jobs of
real-time and best-effort contexts alike share those slots by deficit round
robin, in proportion to their contexts' ``WEIGHT``. A job's reads keep its
context's class.

Writeback round robin
~~~~~~~~~~~~~~~~~~~~~

The round robin charges each context in lookup passes, not in slots. A pass
is one cycle of the texel cache's tag compare stage taken by a writeback
slot of the context on its way from the footprint stage, so a slot costs
one pass, plus one for each extra pass that a bank conflict of its
footprint needs. A context at 8x minification, whose slots need several
passes, therefore receives its weight's share of the compare stage and no
more. Passes taken again from a retry buffer are not charged, because
retries take the compare stage only in cycles that no new pass wants, or
once in eight cycles, and charging them would lower the share of a context
that is held by its own MSHR cap. The cache reports every charged pass on
``o_be_pass_valid`` and ``o_be_pass_ctx``, and the scheduler subtracts one
from that context's deficit in the cycle after the report.

A context can issue a writeback group when both of these hold:

* it holds at most 40 writeback slots between issue and retire, so a whole
  group of 24 slots (four mesh-mode YUV layers) still fits under its limit
  of 64 (``i_retire`` returns a slot);
* it holds at most 125 staging entries, so the three quads of a whole
  group still fit under 128 (see Writeback staging).

A tile is picked at each work-unit boundary that no due row pair takes.
The current context keeps the walker while it has a runnable job and a
positive deficit. Otherwise the scheduler visits the other contexts in
turn, starting with the one after the current context and ending with the
current context itself. A visited context receives ``BE_QUANTUM`` x
``WEIGHT`` passes, with its deficit capped at twice that, and is picked if
its deficit is then positive. A context whose job waits for a capture of
its eye is not visited.

The visits are decided on the runnable and capture flags of the previous
cycle, and the picked context is checked again against those of the
current cycle. A context that becomes runnable is therefore visited one
cycle later, and a pick whose context was halted, drained, finished or
left without its capture in that cycle is not given. Such a context takes
the turn without a quantum, and the next pick is one cycle later. A
visited context that is not runnable in the current cycle receives no
quantum either.

The walker suspends a tile at the group boundary where its context can no
longer issue, and the tile resumes where it stopped. What happens to the
turn depends on the reason:

* A context out of credits keeps its turn, and the walker issues no
  writeback group until the context's own slots retire. Passing the turn on
  at once would hand each returned credit to whichever context owns it, so
  the shares of contexts held by their own read limits would follow those
  limits instead of ``WEIGHT``.
* A context without room for a group in its staging entries keeps its turn
  in the same way until the output frees one of its entries. Its entries
  are freed as its row pairs leave for the write queue, so the shares of
  contexts held by their write latency follow ``WEIGHT`` too.
* A context whose tile waits for its vertices (see Mesh fetch) keeps its
  turn until they are in the vertex buffer. It is not passed over after
  1024 cycles, because the wait ends with reads of its own context.
* A context that waits 1024 cycles with its turn, with no slot of its own
  retiring and none of its staging entries freed, is passed over while it
  cannot issue a group, and keeps its deficit. It may take a turn again
  once one of its slots retires or one of its entries is freed. A context
  whose write responses are held is passed over in this way.

Note that the walker serves due row pairs in every one of these cases, so
no wait of a writeback context ever holds display work. A context whose
slots retire slowly (one held by its own read limits, or one thrashing in
the cache) or whose entries are freed slowly lowers the writeback rate of
the others for the rest of its turn, by up to 1024 cycles for each of its
retires or frees.

A halted context or one being reset has no runnable job and loses its turn
at once, and its deficit is held at zero. A context keeps its deficit from
one job to the next.

A due row pair waits at most for the rest of the current work unit. An eye
that may start a row pair, and has no more lead than the other eye when
both may, is granted within T + 2G + 4 steps of the walker. T is the
number of groups in a tile (24, fewer when the scaled image is smaller
than a tile), G = ceil(W / 6) is the number of groups in a row pair of a
panel W pixels wide, and a step is a cycle in which the issue queue takes
a group. The figure covers the rest of a tile, two row pairs and the
pipeline steps between them. Pacing does not add to it, because an eye
held by pacing may not start a row pair. It holds
whatever the writeback contexts' credits, holds and halts do, because a
tile whose context cannot issue ends in the step it stops issuing.

.. list-table::
   :header-rows: 1

   * - Port
     - From or to
     - Meaning
   * - ``o_be_pass_valid``
     - scheduler ``i_be_pass_valid``
     - registered, a writeback slot took a new pass of the compare stage
   * - ``o_be_pass_ctx`` [2:0]
     - scheduler ``i_be_pass_ctx``
     - the context of that slot

Writeback staging
~~~~~~~~~~~~~~~~~

The filter sends writeback quads of every context to the output on one
shared stream, and the write path never holds that stream back because of
one context. Outside reset the output takes a writeback quad in the cycle
it is offered.

Each context has its own staging queue of 128 quads at the output. A quad
is placed in its context's queue as it arrives. Quads of a halted context,
or of a context without a valid job, are dropped. A context that halts,
or whose job state is cleared by a context reset, loses the quads in its
queue, so a row pair left partly staged by a reset is never completed by
the next job's quads. Complete row pairs of a tile leave the
queues one at a time, in round robin over the contexts, for a write queue
of three row pairs that all contexts share. A row pair leaves its staging
queue only when its context has room for both of its bursts under the
context's write cap.

The write cap is 64 bursts per context, which keeps 4096 bytes of one
context in flight, about 10 bytes per cycle at 400 cycles of write
latency. A burst counts from the cycle its row pair leaves its staging
queue until its write response is taken, and both bursts of a row pair are
counted even when it writes one row. A
row pair in the shared write queue therefore never waits for responses of
its own context, and a context whose responses are late or held fills only
its own staging queue.

The scheduler keeps one staging entry for every live quad of a writeback
group from the cycle it generates the group until the output frees the
quad's entry, and it issues a writeback group of context c only while at
most 125 quads of context c hold an entry. Quads in the slot path and in
the filter are counted, so a quad always finds room when it reaches the
output and the writeback stream never stalls the filter. A context without
room for a group is treated as one out of credits. Its tile is suspended
at the next group boundary and keeps its turn (see Writeback round robin),
and the tile resumes where it stopped once enough entries are freed.

The output frees a quad's entry in the cycle after one of these events:

* the quad arrives and is dropped, because it lies outside the image or
  its context is halted or has no valid job;
* the quad's row pair leaves the staging queue;
* the queue is emptied, because the context halts or its job state is
  cleared.

The display and writeback streams share one composite pipeline in the
filter and leave it through separate two-entry output buffers. Because the
output takes every writeback quad in the cycle it is offered, a writeback
quad that reaches the last composite stage must always find its buffer
ready, and it never holds a display quad behind it. A writeback quad that
finds its buffer full is an error in the staging entries, not a wait. Both
eyes share the display buffer, so a display quad can still wait for the
other eye's sharpen unit to take its quad.

A context whose write responses are held indefinitely keeps its job
running, issuing nothing once its entries are used, until its job watchdog
halts it or the responses return. The displays and the other contexts'
writeback carry on meanwhile.

.. list-table::
   :header-rows: 1

   * - Port
     - From or to
     - Meaning
   * - ``o_stage_free`` [7:0][7:0]
     - scheduler ``i_stage_free``
     - registered count of the staging entries of context c freed in the
       previous cycle, at most 129

Faults
~~~~~~

A context faults on a read or write response of SLVERR or DECERR, a
descriptor error, or a watchdog timeout (the context has had a read
outstanding, or a job running, with no read completed or tile finished for
``C_WATCHDOG`` microseconds; zero disables it). A microsecond is
``CYCLES_PER_US`` cycles, and a value of 0 counts as 1. The halt is seen
C_WATCHDOG x CYCLES_PER_US + 1 cycles after the first cycle without
progress. The first fault is kept in ``C_FAULT_CODE`` and
``C_FAULT_ADDR``. A watchdog fault or a descriptor error records
address 0. The context halts: it takes no new job, its running job stops, its
layers show its fill colour from the next quad issued on, and quads
already waiting on its reads are completed with its fill colour. Responses
that arrive later for its reads are dropped. It raises
``C_IRQ_STATUS.FAULT``. Other contexts carry on. A writeback job of
another context composites the halted context's layers with the halted
context's fill colour, and its tiles read neither their surfaces nor their
meshes.

Context reset
~~~~~~~~~~~~~

Writing 1 to ``C_RESET.RESET`` starts a context reset. The context takes
no new work and its layers show its fill colour, its in-flight quads,
reads and writes drain, its cache lines are invalidated, its ring indices,
job state and fault record clear, the context is no longer halted, and
then ``C_STATUS.RESETTING`` falls and ``C_IRQ_STATUS.RESET_DONE`` is set.
The context's ``C_CTRL.OPEN``, policy, stream, ring base and bindings are
kept. A reset request while one is running is ignored. The rest of the
engine keeps running.

Quads of the context issued before the request complete normally, and the
reads they need can still be issued during the drain, within the context's
own bucket and caps. Quads issued from the cycle after the request show the
fill colour and read nothing. ``RESET_DONE`` is set at most 32 cycles after
the last of these events: the request, the retire of the context's last
quad issued before it, and the return of the last response to a read or
write of the context. Because the drain waits for memory, the time from the
request depends on the responses still owed to the context.

Registers
---------

The global page is at 0x0000 and context c's page at 0x1000 x (c + 1).
Addresses beyond 0x8FFF, and offsets that no table lists, are unmapped.

Access rules, in order:

#. An access to an unmapped address fails.
#. A write to a read-only register fails.
#. A write to the global page needs a privileged access (``PPROT[0]`` = 1),
   and a write to ``DISP_SECURE`` also a secure one (``PPROT[1]`` = 0).
#. Any access to a secure context's page needs a secure access.
#. A write to ``C_POLICY``, ``C_STREAM``, ``C_RATE``, ``C_CAP`` or
   ``C_WATCHDOG`` needs a privileged access.
#. A write to ``C_STREAM`` while the context is open fails.
#. A write to ``C_POLICY`` whose way mask has fewer than two bits set
   fails.
#. An access to a binding block of a slot that the page's context does not
   own fails.
#. A write that sets ``B_CTRL.PROTECT`` from a context that is not secure
   fails.

A failed access answers with ``o_pslverr`` high, changes nothing and reads
zero. Reads have no side effects. Writes honour ``i_pstrb`` byte by byte,
and a WC register clears only its strobed bytes. An address that is not a
multiple of 4 is unmapped. The access checks are decided in the setup
phase, and the way-mask and ``PROTECT`` checks look at the register value
that the write would leave (``PROTECT`` is set only when ``PSTRB[0]`` and
``PWDATA[5]`` are both set). Bits not listed read zero and ignore writes.
A doorbell or a context reset request takes effect in the cycle after its
write completes. The scheduler works on its own registered copy of the
global page, of each context's policy and of ``SLOT_OWNER``, so it acts on
a write to them one cycle later than the other units do. The texel cache
likewise takes ``WAY_MASK``, ``MSHR_CAP`` and ``BE_MSHR_MAX`` from a
registered copy, so a write to them reaches its lookups and caps one cycle
later.

Access types: RW read-write, RO read-only, W1C write 1 to clear, W1S
write 1 to set (reads the pending bits), WC any write clears.

When an event sets a W1C bit in the cycle that software clears it, the bit
stays set. When a counter counts in the cycle that a write clears it, it
reads 1.

Global page
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x534C0100
     - identification
   * - 0x004
     - CTRL
     - RW
     - 0
     - 0 ENGINE_EN, 1 EYE0_EN, 2 EYE1_EN, 3 LAYOUT_SBS
   * - 0x008
     - STATUS
     - RO
     - 1
     - 0 IDLE (no read or write outstanding), 1 BIND_PENDING0,
       2 BIND_PENDING1 (a binding commit that changes ``ENABLE`` or
       ``MESH`` of a slot of the eye is pending)
   * - 0x00C
     - PANEL_SIZE
     - RW
     - 0x08700870
     - 11:0 WIDTH, 27:16 HEIGHT
   * - 0x010
     - LEAD_TARGET
     - RW
     - 6
     - 3:0 lines of lead the scheduler keeps per eye
   * - 0x014
     - CYCLES_PER_US
     - RW
     - 450
     - 11:0
   * - 0x018
     - BE_QUANTUM
     - RW
     - 64
     - 15:0 lookup passes per DRR round per unit of weight
   * - 0x01C
     - W_THRESH
     - RW
     - 0x00000100
     - 31:0 signed, 24 fraction bits
   * - 0x020
     - DISP_SECURE
     - RW
     - 0
     - 0 SECURE
   * - 0x024
     - UNDERRUN_COLOR
     - RW
     - 0
     - 29:0 pixel word
   * - 0x028, 0x02C
     - UNDERRUN_CNT0, 1
     - WC
     - 0
     - 31:0 underrun beats of output 0, 1, saturating. A fill beat is
       counted within two cycles of its handshake.
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0
     - 0 UNDERRUN0, 1 UNDERRUN1, 2 FRAME0, 3 FRAME1 (last line of a frame
       sent)
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
     - 3:0
   * - 0x038
     - POSE_COMMIT
     - W1S
     - 0
     - 0 EYE0, 1 EYE1
   * - 0x03C
     - FRAME_COUNT
     - RO
     - 0
     - 15:0 frames sent on output 0, 31:16 on output 1
   * - 0x040, 0x044
     - BG_COLOR0, 1
     - RW
     - 0
     - 29:0 pixel word
   * - 0x048
     - SLOT_OWNER
     - RW
     - 0
     - for slot s: bit 4s + 3 VALID, bits 4s + 2 to 4s CTX, a change
       clears the slot
   * - 0x04C
     - BE_MSHR_MAX
     - RW
     - 64
     - 7:0 MSHRs that best-effort contexts may hold together
   * - 0x050, 0x060
     - SHARP0_K0, SHARP1_K0
     - RW
     - 0
     - 7:0 k00, 15:8 k01, 23:16 k02, 31:24 k10
   * - 0x054, 0x064
     - SHARP0_K1, SHARP1_K1
     - RW
     - 1
     - 7:0 k11, 15:8 k12, 23:16 k20, 31:24 k21
   * - 0x058, 0x068
     - SHARP0_K2, SHARP1_K2
     - RW
     - 0
     - 7:0 k22, 11:8 SHIFT, 16 ENABLE
   * - 0x070 to 0x080
     - YUV_M01, M23, M45, M67, M8
     - RW
     - 0
     - m[2i] in 15:0, m[2i + 1] in 31:16, M8 holds m[8] only
   * - 0x084
     - YUV_OFFSET
     - RW
     - 0
     - 9:0 Y offset, 25:16 C offset
   * - 0x088
     - YUV_SITING
     - RW
     - 0
     - 0 SITE_X, 1 SITE_Y
   * - 0x100 + 0x40 s
     - H0 to H8
     - RW
     - 0
     - homography of slot s, shadow, at +0x00 to +0x20
   * - 0x124 + 0x40 s
     - RECT0
     - RW
     - 0
     - 11:0 x0, 27:16 y0, shadow
   * - 0x128 + 0x40 s
     - RECT1
     - RW
     - 0
     - 11:0 x1, 27:16 y1 (exclusive), shadow

Context page
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - C_CTRL
     - RW
     - 0
     - 0 OPEN
   * - 0x004
     - C_POLICY
     - RW, privileged
     - 0x0000FF01
     - 7:0 WEIGHT, 15:8 WAY_MASK, 16 BE_CLASS
   * - 0x008
     - C_STREAM
     - RW, privileged, closed only
     - 0
     - 7:0 SID, 10:8 PROT
   * - 0x00C
     - C_RATE
     - RW, privileged
     - 0
     - 15:0 RATE bytes per microsecond, 31:16 DEPTH bytes
   * - 0x010
     - C_CAP
     - RW, privileged
     - 0x000080FF
     - 7:0 OUT_CAP, 15:8 MSHR_CAP
   * - 0x014
     - C_FILL
     - RW
     - 0
     - RGBA8 fill colour
   * - 0x018
     - C_WATCHDOG
     - RW, privileged
     - 0
     - 15:0 microseconds, 0 disables
   * - 0x01C
     - C_STATUS
     - RO
     - 0
     - 0 OPEN, 1 HALTED, 2 RESETTING, 3 JOB_RUNNING (from the passed check
       of the job's descriptor until the job completes or stops)
   * - 0x020
     - C_IRQ_STATUS
     - W1C
     - 0
     - 0 JOB_DONE, 1 FAULT, 2 RESET_DONE
   * - 0x024
     - C_IRQ_ENABLE
     - RW
     - 0
     - 2:0
   * - 0x028
     - C_RESET
     - W1S
     - 0
     - 0 RESET (reads C_STATUS.RESETTING)
   * - 0x02C
     - C_FAULT_CODE
     - RO
     - 0
     - 3:0 code, 11:8 descriptor error
   * - 0x030, 0x034
     - C_FAULT_ADDR_LO, HI
     - RO
     - 0
     - faulting address, HI in 7:0
   * - 0x040, 0x044
     - C_RING_BASE_LO, HI
     - RW
     - 0
     - LO 31:6, HI 7:0
   * - 0x048
     - C_RING_SIZE
     - RW
     - 0
     - 3:0 log2 of entries
   * - 0x04C
     - C_RING_PROD
     - RW
     - 0
     - 15:0 producer index, a write is the doorbell
   * - 0x050
     - C_RING_CONS
     - RO
     - 0
     - 15:0 consumer index
   * - 0x054
     - C_BIND_COMMIT
     - W1S
     - 0
     - 0 EYE0, 1 EYE1, reads 1 while a commit of a slot of that eye
       owned by this context is pending
   * - 0x100 + 0x40 s
     - B_CTRL
     - RW
     - 0
     - 0 ENABLE, 3:1 FORMAT, 4 MESH, 5 PROTECT
   * - 0x104 + 0x40 s, 0x108 + 0x40 s
     - B_BASE_LO, HI
     - RW
     - 0
     - LO 31:6, HI 7:0
   * - 0x10C + 0x40 s
     - B_PITCH
     - RW
     - 0
     - 15:6 pitch in bytes
   * - 0x110 + 0x40 s
     - B_SIZE
     - RW
     - 0
     - 12:0 width, 28:16 height, in texels
   * - 0x114 + 0x40 s, 0x118 + 0x40 s
     - B_CBASE_LO, HI
     - RW
     - 0
     - chroma plane base
   * - 0x11C + 0x40 s, 0x120 + 0x40 s
     - B_MESH_LO, HI
     - RW
     - 0
     - mesh base, LO 31:6
   * - 0x124 + 0x40 s
     - B_BORDER
     - RW
     - 0
     - RGBA8 border colour

Fault codes are 1 read SLVERR, 2 read DECERR, 3 write SLVERR, 4 write
DECERR, 5 descriptor error, 6 read watchdog, 7 job watchdog. Descriptor
error details are 1 kind, 2 reserved bit, 3 alignment, 4 size, 5 format.

Interrupts
~~~~~~~~~~

``o_ctx_irq[c]`` is high while any bit of ``C_IRQ_STATUS`` & ``C_IRQ_ENABLE``
of context c is set, and ``o_irq`` while any bit of ``IRQ_STATUS`` &
``IRQ_ENABLE`` is.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Shadow write and commit taken in the same cycle
     - The commit copies the value from before the write.
   * - Two commit requests before one boundary
     - One commit, of the shadow values at the boundary.
   * - Binding commit requests for one eye from two contexts
     - Each request commits its own context's slots, at the same frame
       commit point when both are pending there.
   * - ``SLOT_OWNER`` change and a binding commit of that slot taken in one
       cycle
     - The slot is cleared and disabled, and its commit is dropped.
   * - Pose commit request while a binding commit that changes ``ENABLE``
       or ``MESH`` of a slot of the eye is pending
     - Both are taken at the eye's next frame commit point, and the new
       frame's first quad is the first to use them.
   * - Pose commit request while a binding commit of the eye that keeps
       ``ENABLE`` and ``MESH`` is pending
     - The next slice start takes the pose, and the binding waits for
       the frame commit point.
   * - Pose commit request in the cycle of a frame commit point
     - It is not taken there, and the next slice start takes it with the
       shadow values of that slice start.
   * - Binding commit dropped while a pose request waits for it
     - The next slice start takes the pose request.
   * - Second binding and pose commit requests of an eye after a frame
       commit point and before the next slice start
     - The next slice start uses the pose of the first frame commit point,
       and the second requests wait for the following one.
   * - Event and W1C clear of the same bit in one cycle
     - The bit stays set.
   * - Counter event and clearing write in one cycle
     - The counter reads 1.
   * - Two faults of one context in one cycle
     - The read fault is kept, then write, descriptor and watchdog.
   * - Faults of several contexts in one cycle
     - Each context records its own.
   * - Reads of different contexts
     - Real-time contexts are served before best-effort ones. The order
       among contexts of one class is free.
   * - Responses on different IDs
     - Accepted in any order.
   * - Doorbell and job completion of one context in one cycle
     - Both take effect.
   * - Context reset (its clear step) and a ``C_RING_PROD`` write or a fault
       of that context in one cycle
     - The clear wins: no doorbell and no fault are recorded.
   * - Descriptor breaking several rules
     - The lowest detail code is reported.
   * - Context reset requested while a fault of that context is pending
     - The reset proceeds and clears the fault record at its end.
   * - Display quads and writeback quads
     - Display quads go first at every quad boundary. The order between
       writeback jobs of different contexts is free.
   * - Cache line of one context looked up by another
     - Never a hit. A line filled for one context serves only that
       context.
