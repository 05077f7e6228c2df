+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_sched_queue.v
${BV_ROOT}/rtl/bv_sched.v
${BV_ROOT}/dv/sched/bv_sched_chk.sv
${BV_ROOT}/dv/sched/bv_sched_ready_chk.sv
${BV_ROOT}/dv/sched/bv_sched_ahead_chk.sv
${BV_ROOT}/dv/sched/tb_sched.sv
