// Checker binds for the support library
bind ptr_fifo ptr_fifo_chk #(
    .Width(Width),
    .Depth(Depth),
    .RegisteredOutput(RegisteredOutput)
) u_ptr_fifo_chk (.*);

bind ptr_ram_nr1w ptr_ram_nr1w_chk #(
    .Depth    (Depth),
    .Width    (Width),
    .ReadPorts(ReadPorts),
    .Banks    (Banks)
) u_ptr_ram_nr1w_chk (.*);
