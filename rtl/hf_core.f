+incdir+rtl/include
rtl/pkg/hf_pkg.sv
rtl/ecc/hf_ecc_pkg.sv
rtl/remap/hf_remap_pkg.sv
rtl/tmarch/hf_march_pkg.sv
rtl/diag/hf_diag_pkg.sv
rtl/regs/hf_reg_pkg.sv
rtl/axi/hf_axi_pkg.sv
rtl/common/hf_fifo.sv
rtl/common/hf_skid.sv
rtl/ecc/hf_ecc_enc.sv
rtl/ecc/hf_ecc_syndrome.sv
rtl/ecc/hf_ecc_correct.sv
rtl/axi/hf_axi_beat.sv
rtl/axi/hf_axi_cmd.sv
rtl/axi/hf_axi_rd.sv
rtl/axi/hf_axi_wr.sv
rtl/axi/hf_axi_port.sv
rtl/remap/hf_remap_cam.sv
rtl/remap/hf_remap_seq.sv
rtl/remap/hf_remap_ctl.sv
rtl/remap/hf_remap.sv
rtl/tmarch/hf_march_elem.sv
rtl/bank/hf_bank_arb.sv
rtl/bank/hf_bank_wif.sv
rtl/bank/hf_bank_fault.sv
rtl/bank/hf_bank_events.sv
rtl/bank/hf_bank_pipe.sv
rtl/bank/hf_bank.sv
rtl/tmarch/hf_boot_march.sv
rtl/tmarch/hf_tmarch.sv
rtl/scrub/hf_scrub_demand.sv
rtl/scrub/hf_scrub.sv
rtl/diag/hf_diag_intake.sv
rtl/diag/hf_diag_age.sv
rtl/diag/hf_diag_holdoff.sv
rtl/diag/hf_diag_merge.sv
rtl/diag/hf_diag_cam.sv
rtl/diag/hf_diag_dispatch.sv
rtl/diag/hf_diag.sv
rtl/regs/hf_reg_counter.sv
rtl/regs/hf_reg_counters.sv
rtl/regs/hf_reg_log.sv
rtl/regs/hf_reg_irq.sv
rtl/regs/hf_reg_rdata.sv
rtl/regs/hf_regs.sv
rtl/hf_bisr.sv
