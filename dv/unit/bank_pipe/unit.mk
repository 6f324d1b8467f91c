# ----------------------------------------------------------------------------
# unit.mk : bank pipeline unit testbench build and test list
# ----------------------------------------------------------------------------

BANK_PIPE_TOP        := tb_hf_bank_pipe
BANK_PIPE_FILES      := dv/unit/bank_pipe/bank_pipe.f
BANK_PIPE_CPP        :=
BANK_PIPE_KIND       := sv
BANK_PIPE_TESTS      := basic:1 basic:2 rmw:1 rmw:2 table_full:1 table_full:2 priority:1 \
                        priority:2 priority:3 lock:1 lock:2 scrub:1 scrub:2 fault:1 fault:2 \
                        detect:1 detect:2 remap:1 remap:2 reset:1 reset:2 random:1 random:2 \
                        random:3 random:4 idle_payload:1 idle_payload:2

# Known failures, one reason each:
#   priority      an L slot stays idle when the selected request must wait on a row
#   table_full    grants depend on request fields while valid is low
#   idle_payload  the same, with those fields drawn at random every cycle
BANK_PIPE_KNOWN_FAIL := priority table_full idle_payload
