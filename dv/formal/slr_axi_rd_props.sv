// Read routing properties

module slr_axi_rd_props
  import slr_pkg::*;
#(
    parameter int TAGS = 256,
    parameter int CTXS = NUM_CTX,
    parameter int OWED_W = 10
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic     [     2:0] i_req_valid,
    input logic     [     2:0] o_req_ready,
    input rd_req_t  [     2:0] i_req,
    input logic     [     2:0] o_rsp_valid,
    input logic     [     2:0] i_rsp_ready,
    input rd_rsp_t             o_rsp,
    input logic                o_idle
);

  localparam int CLIENTS = 3;

  // reads owed to each client, by context and tag
  logic [CLIENTS-1:0][CTXS-1:0][TAGS-1:0][OWED_W-1:0] owed_r;
  logic [OWED_W+1:0]                                   total_r;
  logic [CLIENTS-1:0]                                  take;
  logic [CLIENTS-1:0]                                  deliver;
  logic [CLIENTS-1:0]                                  release_read;
  logic                                                deliver_owed;
  logic                                                take_room;

  always_comb begin
    deliver_owed = 1'b1;
    take_room = 1'b1;
    for (int k = 0; k < CLIENTS; k++) begin
      take[k] = i_req_valid[k] && o_req_ready[k];
      deliver[k] = o_rsp_valid[k] && i_rsp_ready[k];
      release_read[k] = deliver[k] && o_rsp.last;
      if (take[k]) begin
        take_room = take_room && (int'(i_req[k].ctx) < CTXS) && (int'(i_req[k].tag) < TAGS)
                    && (owed_r[k][i_req[k].ctx][i_req[k].tag] != '1);
      end
      if (deliver[k]) begin
        deliver_owed = deliver_owed && (int'(o_rsp.ctx) < CTXS) && (int'(o_rsp.tag) < TAGS)
                       && (owed_r[k][o_rsp.ctx][o_rsp.tag] != '0);
      end
    end
  end

  // count a read when the master takes it and release it on its last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r  <= '0;
      total_r <= '0;
    end else begin
      for (int k = 0; k < CLIENTS; k++) begin
        logic same;
        same = take[k] && release_read[k] && (i_req[k].ctx == o_rsp.ctx)
               && (i_req[k].tag == o_rsp.tag);
        if (take[k] && !same) begin
          owed_r[k][i_req[k].ctx][i_req[k].tag] <= owed_r[k][i_req[k].ctx][i_req[k].tag] + 1'b1;
        end
        if (release_read[k] && !same) begin
          owed_r[k][o_rsp.ctx][o_rsp.tag] <= owed_r[k][o_rsp.ctx][o_rsp.tag] - 1'b1;
        end
      end
      total_r <= total_r + (OWED_W + 2)'($countones(take))
                 - (OWED_W + 2)'($countones(release_read));
    end
  end

  // check that every beat goes to a client that asked for it
  a_rsp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deliver_owed);
  a_rsp_one_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rsp_valid & (o_rsp_valid - 1'b1)) == '0);

  // check that nothing is owed once the master is idle
  a_idle_nothing_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_idle || (total_r == '0));

  // keep the counters inside their width
  a_owed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_room);

endmodule
