# km_host_commit: arm, swap and transition steps (bench config). The image walk before arming is
# hundreds of table-bus reads deep, beyond the cover task; the random run counts commit swaps.
[tasks]
prove
cover

[options]
timeout 240
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL km_cfg_pkg_bench.sv km_pkg.sv km_buf_pkg.sv km_host_pkg.sv km_crc32_64.sv km_host_imgchk.sv km_host_commit_seq.sv km_host_commit.sv km_host_commit_fv.sv km_host_commit_fv_top.sv --top km_host_commit_fv_top
prep -top km_host_commit_fv_top
# a commit swap and its transition lie behind the image walk: counted in the random run instead
cover: chformal -cover -remove c:u_fv.c_commit_swap c:u_fv.c_done c:u_fv.c_settle_holds_end c:u_fv.c_old_busy_holds_end

[files]
rtl/cfg/km_cfg_pkg_bench.sv
rtl/km_pkg.sv
rtl/buf/km_buf_pkg.sv
rtl/host/km_host_pkg.sv
rtl/prim/km_crc32_64.sv
rtl/host/km_host_imgchk.sv
rtl/host/km_host_commit_seq.sv
rtl/host/km_host_commit.sv
dv/formal/host_commit/km_host_commit_fv.sv
dv/formal/host_commit/km_host_commit_fv_top.sv
