# ----------------------------------------------------------------------------
# top.mk : top-level testbench build and test list
# ----------------------------------------------------------------------------

TOP_TB_TOP     := hf_bisr
TOP_TB_FILES   := dv/hf_bisr_sim.f
TOP_TB_CPP     := dv/tb/tb_main.cpp dv/tb/tests.cpp dv/tb/ref_model.cpp dv/tb/hsiao.cpp \
                  dv/tb/sram_cells.cpp dv/tb/axi_master.cpp dv/tb/apb_master.cpp
TOP_TB_KIND    := cpp

TOP_TESTS      := reset_init:1 reset_init:2 reset_mid_init:1 init_hold:1 reset_mid_traffic:1 \
                  reset_mid_traffic:2 registers:1 init_ctrl:1 random_traffic:1 \
                  random_traffic:2 id_order:1 partial_race:1 partial_race:2 partial_race:3 \
                  narrow:1 narrow:2 narrow_merge:1 zero_strobe:1 address_edges:1 backdoor:1 \
                  ue_read:1 ue_partial_write:1 unsupported:1 lock_early_last:1 detect_only:1 \
                  corrected_reads:1 counter_clear:1 counter_clear:2 fault_random:1 \
                  fault_random:2 limits:1 latency:1 bank_share:1 throughput_read:1 \
                  throughput_write:1 throughput_mixed:1

TOP_KNOWN_FAIL :=
