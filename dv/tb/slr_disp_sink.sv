// Panel-timed display sink BFM

module slr_disp_sink #(
  parameter int INDEX = 0,
  parameter int MAX_FRAMES = 4
) (
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_tvalid,
  output logic        o_tready,
  input  logic [63:0] i_tdata,
  input  logic        i_tuser,
  input  logic        i_tlast,
  input  logic        i_follow,
  input  logic        i_follow_ready
);

  typedef enum int {
    S_OFF,
    S_WAIT_SOF,
    S_ACTIVE,
    S_HBLANK,
    S_VBLANK
  } state_e;

  // settings
  bit          enabled = 1'b0;
  int          width = 64;
  int          height = 32;
  int unsigned rate = 166;
  int unsigned hblank = 64;
  int unsigned vblank = 256;
  int unsigned underrun_color = 32'h0;
  bit          verbose = 1'b1;
  bit          stop_after_beat = 1'b0;
  bit          stop_now = 1'b0;

  // results
  int unsigned     errors = 0;
  int unsigned     frames_done = 0;
  int unsigned     frames_started = 0;
  int unsigned     underrun_beats = 0;
  int unsigned     missing_beats = 0;
  longint unsigned beats = 0;
  longint unsigned frame_end_cycle[MAX_FRAMES];
  int unsigned     frame_pix[MAX_FRAMES][$];
  int              slot_frame[MAX_FRAMES] = '{default: -1};

  // state
  state_e          state = S_OFF;
  int              line = 0;
  int              beat = 0;
  int unsigned     acc = 0;
  int              credit = 0;
  int unsigned     wait_count = 0;
  logic            ready_r = 1'b0;
  longint unsigned cycle = 0;

  assign o_tready = i_follow ? i_follow_ready : ready_r;

  function automatic int beats_per_line();
    return width / 2;
  endfunction

  // Configure size and timing: rate is beats per 256 cycles during active
  // lines, hblank and vblank are idle cycles.
  function automatic void configure(input int w, input int h, input int unsigned beat_rate,
                           input int unsigned hblank_cycles, input int unsigned vblank_cycles);
    width = w;
    height = h;
    rate = (beat_rate > 256) ? 256 : beat_rate;
    hblank = hblank_cycles;
    vblank = vblank_cycles;
  endfunction

  function automatic void start();
    enabled = 1'b1;
  endfunction

  function automatic void stop();
    enabled = 1'b0;
  endfunction

  // Leave the panel scan after the next beat taken, or at the next edge, with TREADY low from
  // then on. A test that stops the engine mid-frame uses this, so the sink does not wait for
  // beats that the engine no longer sends.
  function automatic void halt(input bit after_beat);
    if (after_beat) begin
      stop_after_beat = 1'b1;
    end else begin
      stop_now = 1'b1;
    end
  endfunction

  // Copy a captured frame out; returns 0 unless it is held whole.
  function automatic bit get_frame(input int unsigned index, output int unsigned pix[]);
    int slot = index % MAX_FRAMES;
    if (slot_frame[slot] != int'(index) || index >= frames_done) begin
      pix = new[0];
      return 1'b0;
    end
    pix = new[frame_pix[slot].size()];
    foreach (pix[i]) begin
      pix[i] = frame_pix[slot][i];
    end
    return 1'b1;
  endfunction

  // Read one pixel of a frame that is held, complete or still arriving.
  function automatic bit get_pixel(input int unsigned index, input int pixel,
                                   output int unsigned word);
    int slot = index % MAX_FRAMES;
    word = 0;
    if (slot_frame[slot] != int'(index) || pixel >= frame_pix[slot].size()) begin
      return 1'b0;
    end
    word = frame_pix[slot][pixel];
    return 1'b1;
  endfunction

  // Forget a frame cut off before its last line.
  function automatic void drop_partial();
    if (state == S_ACTIVE || state == S_HBLANK) begin
      slot_frame[frames_started % MAX_FRAMES] = -1;
    end
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR sink%0d: frame %0d line %0d beat %0d: %s", INDEX, frames_started, line,
               beat, msg);
    end
  endfunction

  always @(posedge i_clk) begin
    bit handshake;
    bit active_slot;
    int slot;

    cycle++;
    handshake = i_tvalid && o_tready;

    if (!i_rst_n) begin

      // drop a partial frame, keep completed ones
      if (state == S_ACTIVE || state == S_HBLANK) begin
        drop_partial();
        if (verbose) begin
          $display("sink%0d: reset drops partial frame %0d at line %0d", INDEX, frames_started,
                   line);
        end
        frames_started = frames_done;
      end
      state = enabled ? S_WAIT_SOF : S_OFF;
      line = 0;
      beat = 0;
      acc = 0;
      credit = 0;
      ready_r <= 1'b0;
    end else begin
      active_slot = (state == S_ACTIVE) && o_tready;

      // check and store a beat
      if (handshake) begin
        if (state == S_OFF || state == S_VBLANK || state == S_HBLANK) begin
          fail("beat accepted outside an active line");
        end else begin
          if (state == S_WAIT_SOF) begin
            if (!i_tuser) begin
              fail("first beat of a frame without TUSER");
            end
            slot = frames_started % MAX_FRAMES;
            frame_pix[slot].delete();
            slot_frame[slot] = int'(frames_started);
            state = S_ACTIVE;
            line = 0;
            beat = 0;
            acc = 0;
            credit = 0;
          end else if (i_tuser) begin
            fail("TUSER on a beat other than the first of a frame");
          end
          slot = frames_started % MAX_FRAMES;
          if (i_tlast !== (beat == beats_per_line() - 1)) begin
            fail($sformatf("TLAST %b, expected %b", i_tlast, beat == beats_per_line() - 1));
          end
          if (i_tdata[63:60] != 4'h0) begin
            fail($sformatf("TDATA[63:60] = %h, expected 0", i_tdata[63:60]));
          end
          if (i_tdata[29:0] == underrun_color[29:0] && i_tdata[59:30] == underrun_color[29:0]) begin
            underrun_beats++;
          end
          frame_pix[slot].push_back(int'(i_tdata[29:0]));
          frame_pix[slot].push_back(int'(i_tdata[59:30]));
          beats++;
          if (credit > 0) begin
            credit--;
          end
          beat++;
          if (beat == beats_per_line()) begin
            beat = 0;
            line++;
            wait_count = 0;
            if (line == height) begin
              if (frame_pix[slot].size() != width * height) begin
                fail($sformatf("frame holds %0d pixels, expected %0d", frame_pix[slot].size(),
                               width * height));
              end
              frame_end_cycle[slot] = cycle;
              frames_done++;
              frames_started = frames_done;
              if (verbose) begin
                $display("sink%0d: frame %0d complete at cycle %0d", INDEX, frames_done - 1,
                         cycle);
              end
              line = 0;
              state = S_VBLANK;
            end else begin
              state = S_HBLANK;
            end
          end
        end
      end else if (active_slot && !i_follow) begin
        // The output must fill an underrun with a beat, never leave TVALID low.
        missing_beats++;
        if (missing_beats <= 5) begin
          fail("TREADY high in an active line and no beat offered");
        end
      end else if (i_follow && i_follow_ready && state == S_ACTIVE) begin
        missing_beats++;
        if (missing_beats <= 5) begin
          fail("side-by-side partner took a beat and this output offered none");
        end
      end

      // leave the scan on request
      if (stop_now || (stop_after_beat && handshake)) begin
        if (verbose) begin
          $display("sink%0d: halted at frame %0d line %0d beat %0d", INDEX, frames_started, line,
                   beat);
        end
        stop_now = 1'b0;
        stop_after_beat = 1'b0;
        enabled = 1'b0;
        drop_partial();
        frames_started = frames_done;
        line = 0;
        beat = 0;
        state = S_OFF;
      end

      // advance the panel timing
      case (state)
        S_OFF: begin
          if (enabled) begin
            state = S_WAIT_SOF;
          end
        end
        S_HBLANK: begin
          wait_count++;
          if (wait_count >= hblank) begin
            state = S_ACTIVE;
            acc = 0;
            credit = 0;
          end
        end
        S_VBLANK: begin
          wait_count++;
          if (wait_count >= vblank) begin
            state = enabled ? S_WAIT_SOF : S_OFF;
          end
        end
        S_ACTIVE: begin
          acc += rate;
          if (acc >= 256) begin
            acc -= 256;
            if (credit == 0) begin
              credit = 1;
            end
          end
        end
        default: ;
      endcase
      ready_r <= (state == S_WAIT_SOF) || (state == S_ACTIVE && credit > 0);
      if (state == S_WAIT_SOF) begin
        frames_started = frames_done;
      end
    end
  end

endmodule
