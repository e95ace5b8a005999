[tasks]
count
cover
data
progress_lemmas
progress

[options]
count: mode prove
data: mode bmc
progress_lemmas: mode prove
progress: mode prove
cover: mode cover
cover: depth 8
count: depth 3
data: depth 7
progress_lemmas: depth 3
progress: depth 10
timeout 300

[engines]
smtbmc bitwuzla

[script]
count: read_slang -D GDP_FORMAL --top gdp_merger_framer_formal gdp_pkg.sv gdp_clock_gate.sv gdp_fifo.sv gdp_payload_merger.sv gdp_out_framer.sv gdp_merger_framer_track.sv gdp_merger_framer_formal.sv
cover: read_slang -D GDP_FORMAL --top gdp_merger_framer_formal gdp_pkg.sv gdp_clock_gate.sv gdp_fifo.sv gdp_payload_merger.sv gdp_out_framer.sv gdp_merger_framer_track.sv gdp_merger_framer_formal.sv
data: read_slang -D GDP_FORMAL -D GDP_FORMAL_DATA --top gdp_merger_framer_formal gdp_pkg.sv gdp_clock_gate.sv gdp_fifo.sv gdp_payload_merger.sv gdp_out_framer.sv gdp_merger_framer_track.sv gdp_merger_framer_formal.sv
progress: read_slang -D GDP_FORMAL -D GDP_FORMAL_PROGRESS -G QUEUE=4 -G MAX_BEATS=8 --top gdp_merger_framer_formal gdp_pkg.sv gdp_clock_gate.sv gdp_fifo.sv gdp_payload_merger.sv gdp_out_framer.sv gdp_merger_framer_track.sv gdp_merger_framer_formal.sv
progress_lemmas: read_slang -D GDP_FORMAL -D GDP_FORMAL_PROGRESS -G QUEUE=4 -G MAX_BEATS=8 --top gdp_merger_framer_formal gdp_pkg.sv gdp_clock_gate.sv gdp_fifo.sv gdp_payload_merger.sv gdp_out_framer.sv gdp_merger_framer_track.sv gdp_merger_framer_formal.sv
prep -top gdp_merger_framer_formal
flatten
progress_lemmas: chformal -remove gdp_merger_framer_formal/a_out_progress
progress: chformal -assert2assume gdp_merger_framer_formal/a_* gdp_merger_framer_formal/a_out_progress %d
formalff -declockgate
memory_map -formal

[files]
../rtl/gdp_pkg.sv
../rtl/gdp_clock_gate.sv
../rtl/gdp_fifo.sv
../rtl/gdp_payload_merger.sv
../rtl/gdp_out_framer.sv
../dv/sva/gdp_merger_framer_track.sv
gdp_merger_framer_formal.sv
