# Not passing yet: at_last must also be left unmatched, and the held width of the two copies is
# not related by induction, so frame_width ends undecided.
# The wrapper holds the frame width as the control unit does, loaded only at a commit. The gate
# reloads the last-beat index on every beat, so it, the held width and the beat registers that
# carry the commit to the next clock are left unmatched. The configuration buses are left
# unmatched too, because each matched bit becomes a partition.
[gold]
read_slang gold/rtl/msa_pkg.sv gold/rtl/msa_rx.sv ../../../../dv/mutants/eqy/M24_frame_set.sv --top msa_rx_frame_set --ignore-assertions
prep -top msa_rx_frame_set

[gate]
read_slang gate/rtl/msa_pkg.sv gate/rtl/msa_rx.sv ../../../../dv/mutants/eqy/M24_frame_set.sv --top msa_rx_frame_set --ignore-assertions
prep -top msa_rx_frame_set

[match *]
gold-nomatch *penult_idx_q*
gold-nomatch *beat_valid_q*
gold-nomatch *beat_sof_q*
gold-nomatch *width_q*
gold-nomatch *cfg_frame*
gold-nomatch *cfg_pending*
gold-nomatch *cfg_commit*
gold-nomatch *frame_set*
gate-nomatch *penult_idx_q*
gate-nomatch *beat_valid_q*
gate-nomatch *beat_sof_q*
gate-nomatch *width_q*
gate-nomatch *cfg_frame*
gate-nomatch *cfg_pending*
gate-nomatch *cfg_commit*
gate-nomatch *frame_set*

[strategy sby]
use sby
depth 5
engine smtbmc yices
