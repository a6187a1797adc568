`verilator_config

// Score the RTL only
coverage_off -file "dv/*"
coverage_off -file "rtl/models/*"

// Keep replicated modules apart
// Every instance of a module that is not inlined shares its code, which keeps the C++ of
// the lanes, RAM wrappers and macro models small. The testbench modules stay inlined,
// because the RAM watchers bound into the wrappers call the wrapper's backdoor by an
// upward name, which fails to resolve when the watcher is kept apart.
no_inline -module "RM_*"
no_inline -module "mvr_sram_*"
no_inline -module "mvr_ram_*"
no_inline -module "mvr_secded_*"
no_inline -module "mvr_mul*"
no_inline -module "mvr_div*"
no_inline -module "mvr_sqrt"
no_inline -module "mvr_crc32"
no_inline -module "mvr_fifo"
no_inline -module "mvr_skid"
no_inline -module "mvr_rr_arb"
no_inline -module "mvr_cl_*"
no_inline -module "mvr_co_*"
no_inline -module "mvr_fe_*"
no_inline -module "mvr_gr_*"
no_inline -module "mvr_il_*"
no_inline -module "mvr_ip_*"
no_inline -module "mvr_sb_*"
no_inline -module "mvr_tr_*"
no_inline -module "mvr_vf_*"
no_inline -module "mvr_wp_*"
