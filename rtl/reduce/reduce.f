rtl/reduce/kin_reduce_pkg.sv
rtl/reduce/kin_bypass_fifo.sv
rtl/reduce/kin_sched_pair.sv
rtl/reduce/kin_sched_pending.sv
rtl/reduce/kin_sched_slice.sv
rtl/reduce/kin_scheduler.sv
rtl/reduce/kin_seq_partial.sv
rtl/reduce/kin_seq_queue.sv
rtl/reduce/kin_seq_writeback.sv
rtl/reduce/kin_sequencer.sv
rtl/reduce/kin_reduce.sv
