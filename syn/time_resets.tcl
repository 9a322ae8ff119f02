# Placement has buffered the synchronized reset by now, so its recovery and
# removal checks count from clock tree synthesis to sign-off.
unset_path_exceptions -to [all_registers -async_pins]
