[tasks]
track_safety track
track_full track
track_progress track
track_cover track
track_full_cover track
refdma_progress dma
refdma_cover dma
comp_progress dma
comp_cover dma
comp_write dma
comp_write_cover dma
codec_trip codec
codec_cover codec
mc_progress mcdma
mc_cover mcdma
mc_comp_progress mcdma
mc_comp_cover mcdma
mc_write mcdma

[options]
track_safety: mode prove
track_safety: depth 4
track_full: mode bmc
track_full: depth 10
track_progress: mode prove
track_progress: depth 8
track_cover: mode cover
track_cover: depth 24
track_full_cover: mode cover
track_full_cover: depth 10
refdma_progress: mode bmc
refdma_progress: depth 30
refdma_cover: mode cover
refdma_cover: depth 25
comp_progress: mode bmc
comp_progress: depth 26
comp_cover: mode cover
comp_cover: depth 26
comp_write: mode bmc
comp_write: depth 36
comp_write_cover: mode cover
comp_write_cover: depth 35
codec_trip: mode bmc
codec_trip: depth 43
codec_cover: mode cover
codec_cover: depth 43
mc_progress: mode bmc
mc_progress: depth 24
mc_cover: mode cover
mc_cover: depth 36
mc_comp_progress: mode bmc
mc_comp_progress: depth 26
mc_comp_cover: mode cover
mc_comp_cover: depth 26
mc_write: mode bmc
mc_write: depth 32

[engines]
track: smtbmc yices
refdma_progress: abc bmc3
refdma_cover: smtbmc boolector
comp_progress: abc bmc3
comp_cover: smtbmc boolector
comp_write: abc bmc3
comp_write_cover: smtbmc boolector
codec_trip: abc bmc3
codec_cover: smtbmc boolector
mc_progress: abc bmc3
mc_cover: smtbmc boolector
mc_comp_progress: abc bmc3
mc_comp_cover: smtbmc boolector
mc_write: abc bmc3

[script]
track_safety: read_slang -G ENTRIES=8 --top track_props msa_refdma_track.sv refdma_props.sv
track_full: read_slang -D PROGRESS -G ENTRIES=16 --top track_props msa_refdma_track.sv refdma_props.sv
track_progress: read_slang -D PROGRESS -G ENTRIES=8 --top track_props msa_refdma_track.sv refdma_props.sv
track_cover: read_slang -D PROGRESS -G ENTRIES=8 --top track_props msa_refdma_track.sv refdma_props.sv
track_full_cover: read_slang -D PROGRESS -G ENTRIES=16 --top track_props msa_refdma_track.sv refdma_props.sv
refdma_progress: read_slang -U SYNTHESIS -D REFDMA --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
refdma_cover: read_slang -U SYNTHESIS -D REFDMA --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
comp_progress: read_slang -U SYNTHESIS -D REFDMA -G COMP=1 -G POP_DELAY=2 --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
comp_cover: read_slang -U SYNTHESIS -D REFDMA -G COMP=1 -G POP_DELAY=2 --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
comp_write: read_slang -U SYNTHESIS -D REFDMA -G COMP=1 -G WRITE_ONLY=1 -G POP_DELAY=2 --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
comp_write_cover: read_slang -U SYNTHESIS -D REFDMA -G COMP=1 -G WRITE_ONLY=1 -G POP_DELAY=2 --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
codec_trip: read_slang -U SYNTHESIS -D CODEC -G ROWS=1 -G WIDE=0 -G STEADY=1 --top codec_props msa_pkg.sv msa_clk_gate.sv msa_refdma_dec.sv msa_refdma_enc.sv refdma_props.sv
codec_cover: read_slang -U SYNTHESIS -D CODEC -G ROWS=1 -G WIDE=0 -G STEADY=1 --top codec_props msa_pkg.sv msa_clk_gate.sv msa_refdma_dec.sv msa_refdma_enc.sv refdma_props.sv
mc_progress: read_slang -U SYNTHESIS -D REFDMA -G MC=1 --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
mc_cover: read_slang -U SYNTHESIS -D REFDMA -G MC=1 --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
mc_comp_progress: read_slang -U SYNTHESIS -D REFDMA -G COMP=1 -G MC=1 -G POP_DELAY=2 --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
mc_comp_cover: read_slang -U SYNTHESIS -D REFDMA -G COMP=1 -G MC=1 -G POP_DELAY=2 --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
mc_write: read_slang -U SYNTHESIS -D REFDMA -G MC=1 -G WRITE_ONLY=1 --top refdma_props msa_pkg.sv msa_fifo.sv msa_clk_gate.sv msa_refdma_track.sv msa_refdma_walk.sv msa_refdma_mc.sv msa_refdma_dec.sv msa_refdma_rd_rows.sv msa_refdma_rd_codes.sv msa_refdma_rd.sv msa_refdma_enc.sv msa_refdma_wr.sv msa_refdma.sv refdma_props.sv
track_safety: prep -top track_props
track_full: prep -top track_props
track_progress: prep -top track_props
track_cover: prep -top track_props
track_full_cover: prep -top track_props
dma: prep -flatten -top refdma_props
dma: formalff -declockgate
dma: setundef -init -zero
dma: opt -sat
mcdma: prep -flatten -top refdma_props
mcdma: formalff -declockgate
mcdma: setundef -init -zero
mcdma: opt
codec: prep -flatten -top codec_props
codec: formalff -declockgate
codec: setundef -init -zero

[files]
../../build/formal/rtl/msa_pkg.sv
../../build/formal/rtl/msa_fifo.sv
../../build/formal/rtl/msa_clk_gate.sv
../../build/formal/rtl/msa_refdma_track.sv
../../build/formal/rtl/msa_refdma_walk.sv
../../build/formal/rtl/msa_refdma_mc.sv
../../build/formal/rtl/msa_refdma_dec.sv
../../build/formal/rtl/msa_refdma_rd_rows.sv
../../build/formal/rtl/msa_refdma_rd_codes.sv
../../build/formal/rtl/msa_refdma_rd.sv
../../build/formal/rtl/msa_refdma_enc.sv
../../build/formal/rtl/msa_refdma_wr.sv
../../build/formal/rtl/msa_refdma.sv
refdma_props.sv
