+define+CHR_SMALL
+incdir+rtl
rtl/chr_pkg.sv
rtl/chr_mem_port_pkg.sv
rtl/common/chr_ram_pkg.sv
rtl/common/chr_fifo.sv
rtl/common/chr_ram_1r1w.sv
rtl/common/chr_rr_arb.sv
rtl/chr_mem_port.sv
rtl/chr_mem_port_addr.sv
rtl/chr_mem_port_bucket.sv
rtl/chr_mem_port_issue.sv
rtl/chr_mem_port_rd.sv
rtl/chr_mem_port_req.sv
rtl/chr_mem_port_rsp.sv
rtl/chr_mem_port_wr.sv
dv/unit/mem_port/tb_chr_mem_port.sv
