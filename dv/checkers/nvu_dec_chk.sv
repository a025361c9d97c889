// ============================================================================
// nvu_dec_chk.sv : Viterbi and RS decoder assertions
// ============================================================================
module nvu_dem_vit_chk (
    clk,
    rst_n,
    dem_clear,
    vit_in_valid,
    vit_out_valid,
    vit_out_last,
    req_arrive,
    tb_take,
    fifo_n_q,
    wr_idx_q,
    out_idx_q
);

  input logic clk;
  input logic rst_n;
  input logic dem_clear;
  input logic vit_in_valid;
  input logic vit_out_valid;
  input logic vit_out_last;
  input logic req_arrive;
  input logic tb_take;
  input logic [1:0] fifo_n_q;
  input logic [7:0] wr_idx_q;
  input logic [7:0] out_idx_q;

  a_vit_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) vit_in_valid |=> !vit_in_valid)
  else $error("nvu_dem_vit: symbols in consecutive cycles");

  a_vit_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || dem_clear)
      req_arrive |-> (fifo_n_q != 2'd2 || tb_take))
  else $error("nvu_dem_vit: trace-back request lost");

  a_vit_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n || dem_clear)
      (8'(wr_idx_q - out_idx_q) < 8'd240))
  else $error("nvu_dem_vit: decision ring about to overtake the output");

  a_vit_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) vit_out_last |-> vit_out_valid)
  else $error("nvu_dem_vit: last without a bit");

endmodule

module nvu_dem_rs_chk (
    clk,
    rst_n,
    dem_clear,
    rs_in_valid,
    rs_out_valid,
    rs_out_last,
    rs_out_fail,
    blk_end,
    hold_q,
    solve_start
);

  input logic clk;
  input logic rst_n;
  input logic dem_clear;
  input logic rs_in_valid;
  input logic rs_out_valid;
  input logic rs_out_last;
  input logic rs_out_fail;
  input logic blk_end;
  input logic hold_q;
  input logic solve_start;

  a_rs_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) rs_in_valid |=> !rs_in_valid)
  else $error("nvu_dem_rs: symbols in consecutive cycles");

  a_rs_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n || dem_clear)
      blk_end |-> (!hold_q || solve_start))
  else $error("nvu_dem_rs: block syndromes overwritten before the solver took them");

  a_rs_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rs_out_last || rs_out_fail) |-> rs_out_valid)
  else $error("nvu_dem_rs: status without a symbol");

endmodule

bind nvu_dem_vit nvu_dem_vit_chk u_nvu_dem_vit_chk (.*);
bind nvu_dem_rs nvu_dem_rs_chk u_nvu_dem_rs_chk (.*);
