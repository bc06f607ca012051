--timescale 1ns/1ps
+incdir+${CPT_ROOT}/dv/mcs/tb
+incdir+${CPT_ROOT}/dv/mcs/tests
${CPT_ROOT}/rtl/mcs/cpt_mcs_pkg.sv
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
${CPT_ROOT}/dv/mcs/gls/fakeregfile_32x46.sv
${CPT_MCS_GLS_OUT}/cpt_mcs_top_netlist.v
${CPT_ROOT}/dv/mcs/gls/cpt_mcs_top.sv
${CPT_ROOT}/dv/mcs/gls/cpt_mcs_gls_xcheck.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_dv_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_regmap_pkg.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_host_bfm.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_apb_bfm.sv
${CPT_ROOT}/dv/mcs/tb/cpt_mcs_dfi_phy.sv
${CPT_ROOT}/dv/mcs/tb/tb_mcs.sv
