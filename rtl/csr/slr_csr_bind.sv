// Layer binding shadow and banks of one eye

module slr_csr_bind
  import slr_pkg::*;
  import slr_reg_pkg::*;
  import slr_csr_pkg::*;
#(
    parameter logic EYE = 1'b0
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  csr_wr_t                                i_wr,
    input  logic    [OFFSET_W-1:0]                 i_rd_offset,
    output logic    [  DATA_W-1:0]                 o_rdata,
    input  logic    [NUM_LAYERS-1:0]               i_commit,
    input  logic    [NUM_LAYERS-1:0]               i_owner_change,
    input  logic                                   i_flip,
    input  logic                                   i_capture,
    input  logic    [CAPTURE_W-1:0]                i_capture_bank,
    output bind_t   [SET_BANKS-1:0][NUM_LAYERS-1:0] o_bind,
    output logic                                   o_bank,
    output logic    [NUM_LAYERS-1:0]               o_pending,
    output logic    [NUM_LAYERS-1:0]               o_mode_change,
    output logic    [NUM_LAYERS-1:0]               o_clean,
    input  logic    [NUM_CAPTURE-1:0]              i_capture_busy,
    output logic    [NUM_LAYERS-1:0]               o_sweep_want,
    output logic    [NUM_LAYERS-1:0][7:0]          o_sweep_key,
    input  logic                                   i_sweep_done,
    input  logic    [           7:0]               i_sweep_done_key
);

  localparam int SURFACE_COUNT_W = 5;
  localparam int KEY_SKIP_MAX = NUM_CAPTURE + 1;
  localparam logic [3:0] WORD_CTRL = 4'd0;
  localparam logic [3:0] WORD_BASE_LO = 4'd1;
  localparam logic [3:0] WORD_BASE_HI = 4'd2;
  localparam logic [3:0] WORD_PITCH = 4'd3;
  localparam logic [3:0] WORD_SIZE = 4'd4;
  localparam logic [3:0] WORD_CBASE_LO = 4'd5;
  localparam logic [3:0] WORD_CBASE_HI = 4'd6;
  localparam logic [3:0] WORD_MESH_LO = 4'd7;
  localparam logic [3:0] WORD_MESH_HI = 4'd8;
  localparam logic [3:0] WORD_BORDER = 4'd9;

  bind_t [NUM_LAYERS-1:0]                      shadow_r;
  bind_t [NUM_LAYERS-1:0]                      shadow_nxt;
  bind_t [ SET_BANKS-1:0][     NUM_LAYERS-1:0] bank_set;
  logic                                        wr_hit;
  logic  [           1:0]                      wr_layer;
  logic  [           3:0]                      wr_word;
  bind_t [NUM_LAYERS-1:0]                      written;
  logic  [NUM_LAYERS-1:0]                      surface_change;
  logic  [NUM_LAYERS-1:0]                      taken;
  logic  [NUM_LAYERS-1:0]                      step;
  logic  [NUM_LAYERS-1:0]                      rebound_r;
  logic  [NUM_LAYERS-1:0]                      rebound_nxt;

  // key cleanliness: the current key and the next one are free of old lines
  logic  [NUM_LAYERS-1:0]                      wrapped_r;
  logic  [NUM_LAYERS-1:0]                      cur_clean_r;
  logic  [NUM_LAYERS-1:0]                      ahead_clean_r;
  logic  [NUM_LAYERS-1:0][SURFACE_COUNT_W-1:0] ahead_count_r;
  logic  [NUM_LAYERS-1:0][  SURFACE_COUNT_W:0] next_sum;
  logic  [NUM_LAYERS-1:0]                      next_clean;
  logic  [NUM_LAYERS-1:0][                7:0] cur_key;
  logic  [NUM_LAYERS-1:0][                7:0] next_key;
  logic  [NUM_LAYERS-1:0]                      cur_held;
  logic  [NUM_LAYERS-1:0]                      next_held;

  // register view of one shadow word, which never shows the surface key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DATA_W-1:0] word_view(input bind_t binding, input logic [3:0] word);
    logic [DATA_W-1:0] value;
    value = '0;
    case (word)
      WORD_CTRL: begin
        value[BCTRL_ENABLE] = binding.enable;
        value[BCTRL_FMT_LSB+:3] = binding.fmt;
        value[BCTRL_MESH] = binding.mesh_mode;
        value[BCTRL_PROTECT] = binding.protect;
      end
      WORD_BASE_LO:  value[31:6] = binding.base[31:6];
      WORD_BASE_HI:  value[7:0] = binding.base[39:32];
      WORD_PITCH:    value[15:6] = binding.pitch[15:6];
      WORD_SIZE: begin
        value[12:0]  = binding.width;
        value[28:16] = binding.height;
      end
      WORD_CBASE_LO: value[31:6] = binding.chroma_base[31:6];
      WORD_CBASE_HI: value[7:0] = binding.chroma_base[39:32];
      WORD_MESH_LO:  value[31:6] = binding.mesh_base[31:6];
      WORD_MESH_HI:  value[7:0] = binding.mesh_base[39:32];
      WORD_BORDER:   value = binding.border;
      default:       value = '0;
    endcase
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // fields that describe the surface, whose change moves the surface key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_surface(input bind_t a, input bind_t b);
    return a.fmt == b.fmt && a.base == b.base && a.chroma_base == b.chroma_base
        && a.pitch == b.pitch && a.width == b.width && a.height == b.height;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // decode the shadow write
  assign wr_hit = i_wr.wr && in_slot_block(i_wr.offset) && i_wr.offset[9] == EYE;
  assign wr_layer = i_wr.offset[7:6];
  assign wr_word = block_word(i_wr.offset);

  // The key is the slot number over a 5-bit count, so no two slots share
  // a key. It steps once per commit window of the slot, when the
  // surface changes value or the slot changes owner, to the next count
  // that no binding holds.
  assign taken = {NUM_LAYERS{i_flip}} & o_pending;

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      surface_change[l] = !same_surface(written[l], shadow_r[l]);
      step[l] = (surface_change[l] || i_owner_change[l]) && (!rebound_r[l] || taken[l]);
      rebound_nxt[l] = (rebound_r[l] && !taken[l]) || surface_change[l] || i_owner_change[l];
    end
  end

  // merge the write into the addressed word
  always_comb begin
    logic [DATA_W-1:0] value;
    written = shadow_r;
    value = merge(word_view(shadow_r[wr_layer], wr_word), i_wr.wdata, i_wr.strb);
    if (wr_hit) begin
      case (wr_word)
        WORD_CTRL: begin
          written[wr_layer].enable = value[BCTRL_ENABLE];
          written[wr_layer].fmt = fmt_e'(value[BCTRL_FMT_LSB+:3]);
          written[wr_layer].mesh_mode = value[BCTRL_MESH];
          written[wr_layer].protect = value[BCTRL_PROTECT];
        end
        WORD_BASE_LO:  written[wr_layer].base[31:0] = {value[31:6], 6'd0};
        WORD_BASE_HI:  written[wr_layer].base[39:32] = value[7:0];
        WORD_PITCH:    written[wr_layer].pitch = {value[15:6], 6'd0};
        WORD_SIZE: begin
          written[wr_layer].width = value[12:0];
          written[wr_layer].height = value[28:16];
        end
        WORD_CBASE_LO: written[wr_layer].chroma_base[31:0] = {value[31:6], 6'd0};
        WORD_CBASE_HI: written[wr_layer].chroma_base[39:32] = value[7:0];
        WORD_MESH_LO:  written[wr_layer].mesh_base[31:0] = {value[31:6], 6'd0};
        WORD_MESH_HI:  written[wr_layer].mesh_base[39:32] = value[7:0];
        WORD_BORDER:   written[wr_layer].border = value;
        default: ;
      endcase
    end
  end

  // step keys, then clear slots that change owner down to their key
  always_comb begin
    shadow_nxt = written;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (step[l]) begin
        shadow_nxt[l].surface[SURFACE_COUNT_W-1:0] = next_sum[l][SURFACE_COUNT_W-1:0];
      end
      if (i_owner_change[l]) begin
        shadow_nxt[l] = '{surface: shadow_nxt[l].surface, fmt: FMT_RGBA8, default: '0};
      end
    end
  end

  // shadow registers, keys start at the slot number
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      for (int l = 0; l < NUM_LAYERS; l++) begin
        shadow_r[l].surface <= {EYE, l[1:0], SURFACE_COUNT_W'(1'b0)};
      end
      rebound_r <= '0;
    end else begin
      shadow_r  <= shadow_nxt;
      rebound_r <= rebound_nxt;
    end
  end

  // Keys not yet used since reset need no sweep, because reset empties the
  // cache. A key is held while an enabled display or busy capture entry
  // carries it, and is swept only once nothing holds it.
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic [SET_BANKS-1:0] live;
      logic                 found;
      for (int b = 0; b < SET_BANKS; b++) begin
        live[b] = bank_set[b][l].enable
                  && ((b < 2) || i_capture_busy[(b+NUM_CAPTURE-2)%NUM_CAPTURE]);
      end

      // Pass over counts that a busy capture still carries, so a job that
      // keeps its capture never holds back a commit. Two captures leave one
      // of the next three counts free.
      found = 1'b0;
      next_sum[l] = {1'b0, shadow_r[l].surface[SURFACE_COUNT_W-1:0]}
                    + (SURFACE_COUNT_W + 1)'(KEY_SKIP_MAX);
      for (int d = 1; d <= KEY_SKIP_MAX; d++) begin
        logic [SURFACE_COUNT_W:0] sum;
        logic                     held;
        sum  = {1'b0, shadow_r[l].surface[SURFACE_COUNT_W-1:0]} + (SURFACE_COUNT_W + 1)'(d);
        held = 1'b0;
        for (int b = 0; b < SET_BANKS; b++) begin
          held = held || (live[b] && bank_set[b][l].surface
                          == {shadow_r[l].surface[7:SURFACE_COUNT_W], sum[SURFACE_COUNT_W-1:0]});
        end
        if (!found && !held) begin
          found = 1'b1;
          next_sum[l] = sum;
        end
      end

      cur_key[l] = shadow_r[l].surface;
      next_key[l] = {shadow_r[l].surface[7:SURFACE_COUNT_W], next_sum[l][SURFACE_COUNT_W-1:0]};
      next_clean[l] = (!wrapped_r[l] && !next_sum[l][SURFACE_COUNT_W])
                      || (ahead_clean_r[l]
                          && ahead_count_r[l] == next_sum[l][SURFACE_COUNT_W-1:0]);
      // the next key is held only when every count it may take is held
      next_held[l] = !found;
      cur_held[l] = 1'b0;
      for (int b = 0; b < SET_BANKS; b++) begin
        cur_held[l] = cur_held[l] || (live[b] && bank_set[b][l].surface == cur_key[l]);
      end
      o_sweep_want[l] = (!cur_clean_r[l] && !cur_held[l]) || (!next_clean[l] && !next_held[l]);
      o_sweep_key[l]  = !cur_clean_r[l] ? cur_key[l] : next_key[l];
      if (!cur_clean_r[l] && cur_held[l]) begin
        o_sweep_want[l] = 1'b0;
      end
    end
  end

  // A count ahead is clean when it was never used since reset, or when it
  // was swept as the next key after the last step.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrapped_r <= '0;
      cur_clean_r <= '1;
      ahead_clean_r <= '0;
      ahead_count_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        logic cur_done;
        logic next_done;
        cur_done  = i_sweep_done && i_sweep_done_key == cur_key[l];
        next_done = i_sweep_done && i_sweep_done_key == next_key[l];
        if (step[l]) begin
          wrapped_r[l] <= wrapped_r[l] || next_sum[l][SURFACE_COUNT_W];
          cur_clean_r[l] <= next_clean[l] || next_done;
          ahead_clean_r[l] <= 1'b0;
        end else begin
          cur_clean_r[l] <= cur_clean_r[l] || cur_done;
          if (next_done) begin
            ahead_clean_r[l] <= 1'b1;
            ahead_count_r[l] <= next_sum[l][SURFACE_COUNT_W-1:0];
          end
        end
      end
    end
  end

  assign o_clean = cur_clean_r;

  // hold two banks and the pending request
  slr_csr_bank #(
      .WIDTH  ($bits(bind_t)),
      .ENTRIES(NUM_LAYERS)
  ) u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_shadow      (shadow_r),
      .i_commit      (i_commit),
      .i_drop        (i_owner_change),
      .i_flip        (i_flip),
      .i_capture     (i_capture),
      .i_capture_bank(i_capture_bank),
      .o_set         (bank_set),
      .o_bank        (o_bank),
      .o_pending     (o_pending)
  );

  // read the shadow
  always_comb begin
    o_rdata = '0;
    if (in_slot_block(i_rd_offset) && i_rd_offset[9] == EYE) begin
      o_rdata = word_view(shadow_r[i_rd_offset[7:6]], block_word(i_rd_offset));
    end
  end

  assign o_bind = bank_set;

  // shadow slots whose commit would change the warp mode or the enable
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      o_mode_change[l] = shadow_r[l].enable != bank_set[o_bank][l].enable
                         || shadow_r[l].mesh_mode != bank_set[o_bank][l].mesh_mode;
    end
  end

`ifndef SYNTHESIS
  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_check
    a_commit_clean_key :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip && o_pending[l] |-> cur_clean_r[l]);
    a_next_key_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !next_held[l]);
  end
  a_key_names_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shadow_r[1].surface[7:SURFACE_COUNT_W] == {EYE, 2'd1});
  a_low_bits_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_r[0].base[5:0] == '0 && shadow_r[0].pitch[5:0] == '0);
`endif

endmodule
