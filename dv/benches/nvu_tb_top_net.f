// ============================================================================
// nvu_tb_top_net.f : top-level bench with unit netlists
// ============================================================================
// syn/netlist.sh writes nvu_tb_top_units.f into NVU_NET_DIR from rtl/nvu_top.f
// and the checker list, with the unit netlists in place of their RTL and
// checkers. The cell models in NVU_NET_DIR are a copy of the PDK's that
// netlist.sh adapts to Verilator.
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests/cases
+define+FUNCTIONAL

// RTL units, unit netlists and checkers
-f ${NVU_NET_DIR}/nvu_tb_top_units.f

// PDK models
${NVU_NET_DIR}/sg13g2_stdcell.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_256x32_c2_bm_bist.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_1024x16_c2_bm_bist.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_1024x32_c2_bm_bist.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_256x16_c2_bm_bist.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_256x32_c2_bm_bist.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_512x16_c2_bm_bist.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_512x32_c2_bm_bist.v

// Bench
dv/tb/nvu_apb_host.sv
dv/tb/nvu_tb_top.sv
