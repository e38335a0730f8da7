# Ardara-DDRC timing exceptions before placement

# Time data pins only, because the reset net has no buffer tree until placement and its recovery
# checks mean nothing before then
set_false_path -to [all_registers -async_pins]
