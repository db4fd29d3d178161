rtl/host/sfec_host_pkg.sv
rtl/host/sfec_host_regs.sv
rtl/host/sfec_host_queue.sv
rtl/host/sfec_host_fetch.sv
rtl/host/sfec_host_cpl.sv
rtl/host/sfec_host.sv
rtl/host/sfec_host_chk.sv
rtl/host/sfec_host_queue_chk.sv
