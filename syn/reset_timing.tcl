# Time the reset tree from here on, since placement has buffered it
unset_path_exceptions -to [all_registers -async_pins]
