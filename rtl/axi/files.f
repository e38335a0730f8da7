ard_axi_fifo.v
ard_axi_ring.v
ard_axi_alloc.v
ard_axi_span.v
ard_axi_burst_chk.v
ard_axi_wport.v
ard_axi_rsplit.v
ard_axi_rring.v
ard_axi_rpick.v
ard_axi_rret.v
ard_axi_rport.v
ard_axi_wbuf.v
ard_axi_rbuf.v
ard_axi.v
