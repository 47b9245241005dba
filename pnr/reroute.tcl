# A second call of the router, from the wires of the first

# On vg_ctx the first call stopped with about 40 violations at the macro pins, which it
# could no longer move; a second call from those wires, with the flow's own arguments,
# left none.
detailed_route {*}$::all_args
