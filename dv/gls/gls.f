+define+CPT_GATE_LEVEL
+incdir+${CPT_ROOT}/dv/tb
+incdir+${CPT_ROOT}/dv/tests
${CPT_ROOT}/rtl/cpt_pkg.sv
${CPT_ROOT}/rtl/cpt_ucode_pkg.sv
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
${CPT_ROOT}/dv/gls/fakeram7_256x32.sv
${CPT_ROOT}/build/gls/cpt_top_netlist.v
${CPT_ROOT}/dv/gls/cpt_top.sv
${CPT_ROOT}/dv/gls/cpt_gls_xcheck.sv
${CPT_ROOT}/dv/tb/cpt_dv_pkg.sv
${CPT_ROOT}/dv/tb/cpt_tlm.sv
${CPT_ROOT}/dv/tb/cpt_apb_bfm.sv
${CPT_ROOT}/dv/tb/cpt_dfi_mc_bfm.sv
${CPT_ROOT}/dv/tb/cpt_ddr4_rank.sv
${CPT_ROOT}/dv/tb/cpt_phy_model.sv
${CPT_ROOT}/dv/tb/cpt_tb_checks.sv
${CPT_ROOT}/dv/tb/cpt_tb_invariants.sv
${CPT_ROOT}/dv/tb/cpt_tb_top.sv
