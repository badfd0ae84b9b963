[tasks]
prove
cover
cover_silent

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 32
cover_silent: mode cover
cover_silent: depth 140
timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc boolector
cover_silent: smtbmc boolector

[script]
prove: read_slang --top nmb_march_watchdog_formal nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_agen.sv nmb_march_rom.sv nmb_march_ucode.sv nmb_march_elem.sv nmb_march_window.sv nmb_march.sv nmb_safe_compare.sv nmb_safe_group.sv nmb_march_watchdog_formal.sv
cover: read_slang --top nmb_march_watchdog_formal -G WATCHDOG_MIN=8 -G WATCHDOG_MAX=8 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_agen.sv nmb_march_rom.sv nmb_march_ucode.sv nmb_march_elem.sv nmb_march_window.sv nmb_march.sv nmb_safe_compare.sv nmb_safe_group.sv nmb_march_watchdog_formal.sv
cover_silent: read_slang --top nmb_march_watchdog_formal -G WATCHDOG_MIN=64 -G WATCHDOG_MAX=64 -G GUIDED=1 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_agen.sv nmb_march_rom.sv nmb_march_ucode.sv nmb_march_elem.sv nmb_march_window.sv nmb_march.sv nmb_safe_compare.sv nmb_safe_group.sv nmb_march_watchdog_formal.sv
prep -top nmb_march_watchdog_formal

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
rtl/safe/nmb_safe_compare.sv
rtl/safe/nmb_safe_group.sv
dv/formal/nmb_march_watchdog_formal.sv
