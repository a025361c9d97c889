// ============================================================================
// nvu_cir_ctrl.v : CIR unit control state machine
// ============================================================================
module nvu_cir_ctrl (
    clk,
    rst_n,
    seq_abort,
    sfd_acc_start,
    cfg_prf,
    cfg_code_len,
    s0_start,
    s0_cancel,
    map_hit,
    map_stop,
    map_quiet,
    drained,
    dsp_fin,
    sat_evt,
    start_take,
    kill,
    go,
    st_arm,
    st_run,
    st_dsp,
    mode_l4,
    mode_long,
    cir_idle,
    cir_sat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nvu_params.vh"
  `include "nvu_cir_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LONG_CODE_LEN = NVU_CIR_LC_LONG;
  parameter integer MAX_SPREAD = NVU_CIR_ACCS / NVU_CIR_SLOTS;

  // A reduced build holds the mode bits at their constant value
  localparam HAS_L4 = (MAX_SPREAD == NVU_CIR_ACCS / NVU_CIR_SLOTS) ? 1'b1 : 1'b0;
  localparam HAS_LONG = (LONG_CODE_LEN == NVU_CIR_LC_LONG) ? 1'b1 : 1'b0;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire seq_abort;
  input wire sfd_acc_start;
  input wire cfg_prf;
  input wire cfg_code_len;
  input wire s0_start;
  input wire s0_cancel;
  input wire map_hit;
  input wire map_stop;
  input wire map_quiet;
  input wire drained;
  input wire dsp_fin;
  input wire sat_evt;

  output wire start_take;
  output wire kill;
  output wire go;
  output wire st_arm;
  output wire st_run;
  output wire st_dsp;
  output reg mode_l4;
  output reg mode_long;
  output wire cir_idle;
  output reg cir_sat;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [NVU_CIR_ST_W-1:0] st_q;

  wire st_idle = (st_q == NVU_CIR_ST_IDLE);
  wire st_drain = (st_q == NVU_CIR_ST_DRAIN);

  assign st_arm = (st_q == NVU_CIR_ST_ARM);
  assign st_run = (st_q == NVU_CIR_ST_RUN);
  assign st_dsp = (st_q == NVU_CIR_ST_DSP);

  assign cir_idle = (st_idle | (st_dsp & dsp_fin)) & ~s0_start;
  assign start_take = sfd_acc_start & cir_idle & ~seq_abort;

  // Cancel is refused once the confirmation has stopped the accumulation
  wire cancel_take = s0_cancel & ((st_idle & s0_start) | st_arm | (st_run & ~map_stop));

  assign kill = seq_abort | cancel_take;
  assign go   = st_drain & drained & ~seq_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= NVU_CIR_ST_IDLE;
    end else if (kill) begin
      st_q <= NVU_CIR_ST_IDLE;
    end else begin
      case (st_q)
        NVU_CIR_ST_IDLE: begin
          if (s0_start) begin
            st_q <= map_hit ? NVU_CIR_ST_RUN : NVU_CIR_ST_ARM;
          end
        end
        NVU_CIR_ST_ARM: begin
          if (map_hit) begin
            st_q <= NVU_CIR_ST_RUN;
          end
        end
        NVU_CIR_ST_RUN: begin
          if (map_quiet) begin
            st_q <= NVU_CIR_ST_DRAIN;
          end
        end
        NVU_CIR_ST_DRAIN: begin
          if (go) begin
            st_q <= NVU_CIR_ST_DSP;
          end
        end
        NVU_CIR_ST_DSP: begin
          if (dsp_fin) begin
            st_q <= NVU_CIR_ST_IDLE;
          end
        end
        default: begin
          st_q <= NVU_CIR_ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Mode and saturation
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_l4   <= HAS_L4;
      mode_long <= 1'b0;
      cir_sat   <= 1'b0;
    end else begin
      if (start_take) begin
        mode_l4   <= ~cfg_prf & HAS_L4;
        mode_long <= cfg_code_len & HAS_LONG;
      end
      if (s0_start) begin
        cir_sat <= 1'b0;
      end else if (sat_evt) begin
        cir_sat <= 1'b1;
      end
    end
  end

endmodule
