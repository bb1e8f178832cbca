# ATE output credit proof on the fabric's channel groups

[tasks]
prove
prove_large
cover
cover_large

[options]
prove: mode prove
prove: depth 2
prove_large: mode prove
prove_large: depth 2
cover: mode cover
cover: depth 30
cover_large: mode cover
cover_large: depth 30
multiclock off

[engines]
prove: smtbmc bitwuzla
prove_large: smtbmc bitwuzla
cover: smtbmc yices
cover_large: smtbmc yices

[script]
prove: read_slang --top blh_fabric_ate_formal blh_build_pkg_formal.sv blh_pkg.sv blh_fifo.sv blh_fabric_ate.sv blh_formal_credits.sv blh_fabric_ate_formal.sv
cover: read_slang --top blh_fabric_ate_formal blh_build_pkg_formal.sv blh_pkg.sv blh_fifo.sv blh_fabric_ate.sv blh_formal_credits.sv blh_fabric_ate_formal.sv
prove_large: read_slang --top blh_fabric_ate_formal blh_build_pkg.sv blh_pkg.sv blh_fifo.sv blh_fabric_ate.sv blh_formal_credits.sv blh_fabric_ate_formal.sv
cover_large: read_slang --top blh_fabric_ate_formal blh_build_pkg.sv blh_pkg.sv blh_fifo.sv blh_fabric_ate.sv blh_formal_credits.sv blh_fabric_ate_formal.sv
prep -top blh_fabric_ate_formal

[files]
dv/formal/blh_build_pkg_formal.sv
rtl/build/large/blh_build_pkg.sv
rtl/blh_pkg.sv
rtl/common/blh_fifo.sv
rtl/fabric/blh_fabric_ate.sv
dv/formal/blh_formal_credits.sv
dv/formal/blh_formal_reset_start.svh
dv/formal/fabric_ate/blh_fabric_ate_formal.sv
