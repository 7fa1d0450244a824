[tasks]
clear
stale
time time_mem15 time_inv time_inv15 time_hold12: bound
passthrough

[options]
clear: mode prove
clear: depth 3
stale: mode prove
stale: depth 6
bound: mode prove
bound: depth 4
passthrough: mode prove
passthrough: depth 3
timeout 600

[engines]
clear: smtbmc bitwuzla
stale: smtbmc bitwuzla
bound: smtbmc bitwuzla
passthrough: smtbmc bitwuzla

[script]
clear: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_tag_pkg.sv alp_tag_arb.sv alp_tag_cache.sv alp_tag_epoch.sv alp_tag_out.sv alp_tag_engine.sv alp_tag_inv_props.sv alp_tag_inv_bind.sv alp_tag_engine_fv.sv --top alp_tag_engine_fv
stale: read_slang -D FORMAL -D ALP_TAG_STALE alp_pkg.sv alp_fv_pkg.sv alp_tag_pkg.sv alp_tag_arb.sv alp_tag_cache.sv alp_tag_epoch.sv alp_tag_out.sv alp_tag_engine.sv alp_tag_stale_props.sv alp_tag_stale_fv_bind.sv alp_tag_engine_fv.sv --top alp_tag_engine_fv
--pycode-begin--
# Memory latency N, result-port stall S and whether operations run, with the bounds they give
settings = {
    "time": (2, 30, False), "time_mem15": (15, 30, False),
    "time_inv": (2, 30, True), "time_inv15": (15, 30, True), "time_hold12": (2, 12, False),
}
if task in settings:
    latency, stall, operations = settings[task]
    context_bound = (3 if operations else 2) * latency + 4 * stall + 27
    bypass_bound = 4 * stall + 5
    defines = "-D ALP_TAG_TIME -D ALP_TAG_MEM_LATENCY=%d -D ALP_TAG_RESULT_STALL=%d" % (latency, stall)
    defines += " -D ALP_TAG_CONTEXT_BOUND=%d -D ALP_TAG_BYPASS_BOUND=%d" % (context_bound, bypass_bound)
    defines += " -D ALP_TAG_REFUSAL_BOUND=%d" % ((3 if operations else 2) * latency + 2 * stall + 24)
    if not operations:
        defines += " -D ALP_TAG_OPS_OFF"
    output("read_slang -D FORMAL %s alp_pkg.sv alp_fv_pkg.sv alp_tag_pkg.sv alp_tag_arb.sv alp_tag_cache.sv alp_tag_epoch.sv alp_tag_out.sv alp_tag_engine.sv alp_tag_flow_props.sv alp_tag_flow_fv_bind.sv alp_tag_time_props.sv alp_tag_time_fv_bind.sv alp_tag_engine_fv.sv --top alp_tag_engine_fv" % defines)
--pycode-end--
passthrough: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_tag_pkg.sv alp_tag_arb.sv alp_tag_cache.sv alp_tag_epoch.sv alp_tag_out.sv alp_tag_engine.sv alp_tag_flow_props.sv alp_tag_flow_fv_bind.sv alp_tag_pass_props.sv alp_tag_pass_bind.sv alp_tag_engine_fv.sv --top alp_tag_engine_fv
prep -top alp_tag_engine_fv
flatten
memory_map
opt -fast

[files]
../rtl/alp_pkg.sv
../rtl/alp_tag_pkg.sv
../rtl/alp_tag_arb.sv
../rtl/alp_tag_cache.sv
../rtl/alp_tag_epoch.sv
../rtl/alp_tag_out.sv
../rtl/alp_tag_engine.sv
alp_fv_pkg.sv
alp_tag_inv_props.sv
alp_tag_inv_bind.sv
alp_tag_stale_props.sv
alp_tag_stale_fv_bind.sv
alp_tag_time_props.sv
alp_tag_time_fv_bind.sv
alp_tag_pass_props.sv
alp_tag_pass_bind.sv
alp_tag_flow_props.sv
alp_tag_flow_fv_bind.sv
alp_tag_engine_fv.sv
