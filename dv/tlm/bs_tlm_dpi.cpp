// Environment lookup for the model's self-tests
#include <cstdlib>

extern "C" const char* bs_tlm_getenv(const char* name) {
    const char* value = std::getenv(name);
    return value ? value : "";
}
