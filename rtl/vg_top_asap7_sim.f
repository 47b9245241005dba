// ASAP7 build for lint and simulation, with the register-file macro's simulation model
-f rtl/vg_top_asap7.f
rtl/macro/fakeregfile_128x64.sv
