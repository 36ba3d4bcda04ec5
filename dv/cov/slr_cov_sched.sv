// Scheduler cover points

module slr_cov_sched
  import slr_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input glb_cfg_t                 i_glb,
    input pose_set_t                i_pose,
    input bind_set_t                i_bind,
    input logic      [NUM_EYES-1:0] i_pose_pending,
    input logic      [NUM_EYES-1:0] i_pose_flip,
    input logic                     i_slot_valid,
    input logic                     i_slot_ready,
    input slot_t                    i_slot,
    input logic                     i_skip
);

  logic off_panel;

  // find a shown layer of the slot's eye that lies wholly off the panel
  always_comb begin
    off_panel = 1'b0;
    if (i_slot_valid && i_slot_ready && !i_slot.be && (i_slot.x == '0)) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        pose_t pose;

        pose = i_pose[i_slot.eye][i_slot.pose_bank][l];
        if (i_bind[i_slot.eye][i_slot.bind_bank][l].enable
            && ((pose.x0 >= i_glb.width) || (pose.y0 >= i_glb.height))) begin
          off_panel = 1'b1;
        end
      end
    end
  end

  // A pose that becomes pending in the cycle its eye flips banks was
  // committed in the last cycle before the slice boundary.
  for (genvar e = 0; e < NUM_EYES; e++) begin : g_eye
    c_pose_last_cycle :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pose_flip[e] && !$past(
        i_pose_pending[e]
    ));
  end

  c_layer_off_panel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_panel);

  c_row_pair_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_skip);

  // a display group cut by the right edge, and a quad slot of a mesh-mode layer
  c_group_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid && i_slot_ready && !i_slot.be && i_slot.first && (i_slot.live_quads != '1));

  c_quad_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid && i_slot_ready && !i_slot.group);

endmodule
