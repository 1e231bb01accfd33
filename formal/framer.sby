[tasks]
check
deep
reach

[options]
check: mode bmc
check: depth 10
reach: mode cover
deep: mode bmc
deep: depth 13
reach: depth 13
timeout 300
deep: timeout 1800

[engines]
check: abc bmc3
deep: abc bmc3
reach: smtbmc yices

[script]
exec -- sed -i -e "s/\$onehot(\([^()]*\))/(\$countones(\1) == 1)/" tmb_framer_check.sv
read_slang tmb_pkg.sv tmb_crc_pkg.sv tmb_build_pkg.sv tmb_word_if.sv tmb_stream_if.sv tmb_reserve_if.sv tmb_framer_check.sv tmb_packet_store.sv tmb_framer.sv tmb_framer_props.sv --top tmb_framer_props
prep -top tmb_framer_props
memory_map
opt -full

[files]
rtl/pkg/tmb_pkg.sv
rtl/pkg/tmb_crc_pkg.sv
rtl/pkg/small/tmb_build_pkg.sv
rtl/if/tmb_word_if.sv
rtl/if/tmb_stream_if.sv
rtl/if/tmb_reserve_if.sv
rtl/ingress/tmb_framer_check.sv
rtl/ingress/tmb_packet_store.sv
rtl/ingress/tmb_framer.sv
formal/tmb_framer_props.sv
