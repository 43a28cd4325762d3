rtl/regs/ud_regs_count.sv
rtl/regs/ud_regs_desc.sv
rtl/regs/ud_regs_check.sv
rtl/regs/ud_regs_commit.sv
rtl/regs/ud_regs_tenant.sv
rtl/regs/ud_regs_global.sv
rtl/regs/ud_regs_apb.sv
rtl/regs/ud_regs_load.sv
rtl/regs/ud_regs.sv
