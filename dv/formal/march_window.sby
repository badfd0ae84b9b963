[tasks]
bounded
bounded_one
cover_refuse
cover_word

[options]
bounded: mode bmc
bounded: depth 120
bounded_one: mode bmc
bounded_one: depth 120
cover_refuse: mode cover
cover_refuse: depth 45
cover_word: mode cover
cover_word: depth 95
timeout 900

[engines]
bounded: abc bmc3
bounded_one: abc bmc3
cover_refuse: smtbmc boolector
cover_word: smtbmc boolector

[script]
bounded: read_slang --top nmb_march_window_formal nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_agen.sv nmb_march_rom.sv nmb_march_ucode.sv nmb_march_elem.sv nmb_march_window.sv nmb_march.sv nmb_march_window_formal.sv
bounded_one: read_slang --top nmb_march_window_formal -G USER_OPS=1 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_agen.sv nmb_march_rom.sv nmb_march_ucode.sv nmb_march_elem.sv nmb_march_window.sv nmb_march.sv nmb_march_window_formal.sv
cover_refuse: read_slang --top nmb_march_window_formal -G GUIDED=1 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_agen.sv nmb_march_rom.sv nmb_march_ucode.sv nmb_march_elem.sv nmb_march_window.sv nmb_march.sv nmb_march_window_formal.sv
cover_word: read_slang --top nmb_march_window_formal -G GUIDED=2 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_agen.sv nmb_march_rom.sv nmb_march_ucode.sv nmb_march_elem.sv nmb_march_window.sv nmb_march.sv nmb_march_window_formal.sv
prep -top nmb_march_window_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
rtl/cfg/small/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/pkg/nmb_if.sv
rtl/group/nmb_agen.sv
rtl/group/nmb_march_rom.sv
rtl/group/nmb_march_ucode.sv
rtl/group/nmb_march_elem.sv
rtl/group/nmb_march_window.sv
rtl/group/nmb_march.sv
dv/formal/nmb_march_window_formal.sv
