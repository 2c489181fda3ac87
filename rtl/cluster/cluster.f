fm_tcdm_reservation.sv
fm_tcdm_bank.sv
fm_tcdm.sv
fm_dma_pkg.sv
fm_dma_tcdm.sv
fm_dma_queue.sv
fm_dma_issuer.sv
fm_dma_writer.sv
fm_dma.sv
fm_ebp.sv
fm_power.sv
fm_ni_requester.sv
fm_ni_server.sv
fm_ni.sv
fm_cluster_demux.sv
fm_cluster_periph.sv
fm_cluster.sv
