[tasks]
ids
responses
bound
refusal
refusal_room
refusal_full refusal_ids: long

[options]
ids: mode prove
responses: mode prove
responses: depth 4
bound: mode bmc
bound: depth 25
refusal: mode prove
refusal: depth 10
refusal_room: mode prove
refusal_room: depth 4
refusal_full: mode prove
refusal_full: depth 4
refusal_ids: mode prove
refusal_ids: depth 14
~long: timeout 300
long: timeout 1500

[engines]
ids: abc pdr
responses: smtbmc bitwuzla
bound: abc bmc3
refusal: smtbmc bitwuzla
refusal_room: smtbmc bitwuzla
refusal_full: smtbmc bitwuzla
refusal_ids: smtbmc bitwuzla

[script]
ids: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_mem_pool.sv alp_mem_port.sv alp_mem_port_props.sv alp_mem_port_fv.sv --top alp_mem_port_fv
responses: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_mem_pool.sv alp_mem_port.sv alp_mem_port_props.sv alp_mem_port_fv.sv --top alp_mem_port_fv
bound: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_mem_pool.sv alp_mem_port.sv alp_mem_port_props.sv alp_mem_port_fv.sv --top alp_mem_port_fv -G SourceWidth=1 -G AxiIds=2 -G CheckDepth=2 -G AmoSlots=1 -G ReadyStall=1 -G CheckLatency=1 -G MemLatency=1 -G ResponseBound=15
refusal: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_mem_pool.sv alp_mem_port.sv alp_mem_port_props.sv alp_mem_port_fv.sv --top alp_mem_port_fv -G SourceWidth=1 -G AxiIds=2 -G CheckDepth=2 -G AmoSlots=1 -G ReadyStall=1 -G CheckLatency=1 -G MemLatency=1 -G ResponseBound=15 -G CheckWalkRefusal=1 -G WalkRefusal=6
refusal_room: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_mem_pool.sv alp_mem_port.sv alp_mem_port_props.sv alp_mem_port_fv.sv --top alp_mem_port_fv -G SourceWidth=1 -G CheckWalkRefusal=1 -G WalkRefusal=1
refusal_full: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_mem_pool.sv alp_mem_port.sv alp_mem_port_props.sv alp_mem_port_fv.sv --top alp_mem_port_fv -G SourceWidth=1 -G AxiIds=32 -G CheckDepth=8 -G AmoSlots=4 -G CheckWalkRefusal=1 -G WalkRefusal=1
refusal_ids: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_mem_pool.sv alp_mem_port.sv alp_mem_port_props.sv alp_mem_port_fv.sv --top alp_mem_port_fv -G CheckWalkRefusal=1 -G WalkRefusal=9
prep -top alp_mem_port_fv
flatten
memory_map
opt -fast
ids: chformal -remove alp_mem_port_fv/*helper_* alp_mem_port_fv/*in_time alp_mem_port_fv/*latency alp_mem_port_fv/*counted alp_mem_port_fv/*expected
responses: chformal -remove alp_mem_port_fv/*in_time alp_mem_port_fv/*latency alp_mem_port_fv/*unused alp_mem_port_fv/*apart
refusal: chformal -remove alp_mem_port_fv/*in_time alp_mem_port_fv/*unused alp_mem_port_fv/*apart
refusal_room: chformal -remove alp_mem_port_fv/*in_time alp_mem_port_fv/*unused alp_mem_port_fv/*apart alp_mem_port_fv/*helper_b_allowed
refusal_full: chformal -remove alp_mem_port_fv/*in_time alp_mem_port_fv/*unused alp_mem_port_fv/*apart alp_mem_port_fv/*helper_b_allowed
refusal_ids: chformal -remove alp_mem_port_fv/*in_time alp_mem_port_fv/*unused alp_mem_port_fv/*apart
bound: chformal -remove alp_mem_port_fv/*helper_* alp_mem_port_fv/*counted alp_mem_port_fv/*expected alp_mem_port_fv/*unused alp_mem_port_fv/*apart

[files]
../rtl/alp_pkg.sv
../rtl/alp_mem_pool.sv
../rtl/alp_mem_port.sv
alp_fv_pkg.sv
alp_mem_port_props.sv
alp_mem_port_fv.sv
