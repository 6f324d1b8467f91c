# ----------------------------------------------------------------------------
# unit.mk : bank pipeline unit testbench build and test list
# ----------------------------------------------------------------------------

BANK_PIPE_TOP        := tb_hf_bank_pipe
BANK_PIPE_FILES      := dv/unit/bank_pipe/bank_pipe.f
BANK_PIPE_CPP        :=
BANK_PIPE_KIND       := sv
BANK_PIPE_TESTS      := basic:1 basic:2 rmw:1 rmw:2 table_full:1 table_full:2 priority:1 \
                        priority:2 priority:3 lock:1 lock:2 lock_stream:1 lock_stream:2 \
                        scrub:1 scrub:2 fault:1 fault:2 detect:1 detect:2 remap:1 remap:2 \
                        reset:1 reset:2 random:1 random:2 random:3 random:4 idle_payload:1 \
                        idle_payload:2 chain:1 chain:2 hold_pattern:1 repair_aged:1 \
                        repair_aged:2 chain_random:1 chain_random:2 chain_random:3 \
                        chain_stray:1 chain_stray:2

BANK_PIPE_KNOWN_FAIL :=
