[tasks]
check
deep
reach
crc

[options]
check: mode bmc
check: depth 10
reach: mode cover
deep: mode bmc
deep: depth 12
reach: depth 13
crc: mode bmc
crc: depth 3
timeout 300
deep: timeout 1800

[engines]
check: abc bmc3
deep: smtbmc bitwuzla
reach: smtbmc yices
crc: abc bmc3

[script]
~crc: exec -- sed -i -e "s/\$onehot(\([^()]*\))/(\$countones(\1) == 1)/" tmb_framer_check.sv
check: read_slang tmb_pkg.sv tmb_crc_pkg.sv tmb_build_pkg.sv tmb_word_if.sv tmb_stream_if.sv tmb_reserve_if.sv tmb_framer_check.sv tmb_packet_store.sv tmb_framer.sv tmb_framer_props.sv --top tmb_framer_props
deep: read_slang tmb_pkg.sv tmb_crc_pkg.sv tmb_build_pkg.sv tmb_word_if.sv tmb_stream_if.sv tmb_reserve_if.sv tmb_framer_check.sv tmb_packet_store.sv tmb_framer.sv tmb_framer_props.sv --top tmb_framer_props -G CRC_WORDWISE=1
reach: read_slang tmb_pkg.sv tmb_crc_pkg.sv tmb_build_pkg.sv tmb_word_if.sv tmb_stream_if.sv tmb_reserve_if.sv tmb_framer_check.sv tmb_packet_store.sv tmb_framer.sv tmb_framer_props.sv --top tmb_framer_props
crc: read_slang tmb_crc_pkg.sv tmb_crc_props.sv --top tmb_crc_props
~crc: prep -top tmb_framer_props
crc: prep -top tmb_crc_props
~crc: memory_map
~crc: opt -full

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
formal/tmb_crc_props.sv
