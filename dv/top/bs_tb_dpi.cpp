// Environment lookup for the testbench
#include <cstdlib>

extern "C" const char* bs_tb_getenv(const char* name) {
    const char* value = std::getenv(name);
    return value ? value : "";
}
