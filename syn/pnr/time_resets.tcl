# The reset nets are buffered from placement on, so recovery and removal are timed again from the
# clock tree to the end of the flow.
unset_path_exceptions -to [all_registers -async_pins]
