`verilator_config

// At the reduced size a stream number keeps its format width (StreamBits) as an index into
// arrays of two streams, and a memory tag keeps its format width (TagBits) as an index into
// arrays of 16 tags. The design issues no stream or tag beyond the configuration's own.
lint_off -rule WIDTHTRUNC -file "*" -match "Bit extraction of var?1:0? requires 1 bit index, not 3 bits."
lint_off -rule WIDTHTRUNC -file "*" -match "Bit extraction of var?15:0? requires 4 bit index, not 6 bits."
