// server-ddr5 configuration: shared RTL plus its top wrapper (top module ard_ddrc_server_ddr5).
-f rtl/ard_rtl.f
rtl/top/ard_ddrc_server_ddr5.sv
