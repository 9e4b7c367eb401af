+incdir+../../../../rtl/include
../../../../rtl/jf_lsc_bus_reqbuf.v
../../../../rtl/jf_lsc_bus_reads.v
../../../../rtl/jf_lsc_bus.v
jf_lsc_bus_tb.sv
