+incdir+rtl/common
rtl/fault/fn_fault_pkg.sv
rtl/fault/fn_fault_wdog.sv
rtl/fault/fn_fault_ctx.sv
rtl/fault/fn_fault.sv
