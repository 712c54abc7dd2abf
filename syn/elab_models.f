-f rtl/lib/synth.f
syn/macro_blackboxes.sv
