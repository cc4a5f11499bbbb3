// Top-level testbench sources in compile order (paths relative to the repository), after
// rtl/ard_rtl.f. The DDR4 configuration wrappers are listed here because rtl/ard_rtl.f holds
// the shared RTL only; tb_top instantiates the one picked by ARD_CFG_SERVER_RDIMM or
// ARD_CFG_AUTOMOTIVE_X8. At ARD_CFG_SERVER_DDR5 the build reads rtl/ard_server_ddr5.f (the
// shared RTL and the server-ddr5 wrapper) in place of rtl/ard_rtl.f.
+incdir+dv/agents/axi
+incdir+dv/agents/apb
+incdir+dv/agents/dfi
+incdir+dv/sb
+incdir+dv/cov
+incdir+dv/tb
+incdir+dv/tests
+incdir+dv/sw
rtl/top/ard_ddrc_server_rdimm.sv
rtl/top/ard_ddrc_automotive_x8.sv
dv/tb/ard_tb_cfg_pkg.sv
dv/model/ard_model_pkg.sv
dv/model/ard_model.cpp
dv/agents/axi/ard_axi_if.sv
dv/agents/axi/ard_axi_agent_pkg.sv
dv/agents/apb/ard_apb_if.sv
dv/agents/apb/ard_apb_agent_pkg.sv
dv/agents/dfi/ard_dfi_if.sv
dv/agents/dfi/ard_dfi5_if.sv
dv/agents/dfi/ard_dfi_pkg_dv.sv
dv/tb/ard_tb_ctrl_if.sv
dv/sw/ard_sw_pkg.sv
dv/tb/ard_env_pkg.sv
dv/tests/ard_test_pkg.sv
dv/tb/tb_top.sv
dv/cov/ard_cov_bind.sv
// The shipped driver with the testbench's register access (dv/sw) in place of sw/ard_io.c;
// Verilator compiles these C99 sources with the C++ compiler. The driver thread needs POSIX
// threads.
sw/ard_driver.c
dv/sw/ard_io_dpi.c
dv/sw/ard_sw_flow.c
dv/sw/ard_regs_table.c
-LDFLAGS -pthread
