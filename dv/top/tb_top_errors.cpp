// Count of errors the Verilated model has raised, RTL assertion failures included
#include "verilated.h"

extern "C" int tb_top_error_count() { return Verilated::threadContextp()->errorCount(); }
