// RAM hook for the local register window testbench, whose macros are never read back

extern "C" void cor_ram_register(const char*, int, int) {}
