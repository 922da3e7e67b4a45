`verilator_config

// testbench arithmetic mixes int loop counters with narrow AXI fields on purpose
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
