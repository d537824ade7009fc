// ============================================================================
// lq_dpi_crc.c : zlib crc32 access for the testbench
// ============================================================================
// zlib is loaded when first used, so that a file list carries no linker
// option and both simulators take the same list.
#include <dlfcn.h>
#include <stdio.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned long (*lq_crc32_t)(unsigned long crc, const unsigned char *buffer, unsigned int length);

static lq_crc32_t lq_zlib_crc32(void) {
  static lq_crc32_t function;
  if (function == NULL) {
    void *library = dlopen("libz.so.1", RTLD_NOW | RTLD_GLOBAL);
    if (library == NULL) library = dlopen("libz.so", RTLD_NOW | RTLD_GLOBAL);
    if (library != NULL) function = (lq_crc32_t)dlsym(library, "crc32");
    if (function == NULL) {
      fprintf(stderr, "lq_dpi_crc: zlib crc32 not found: %s\n", dlerror());
      exit(2);
    }
  }
  return function;
}

// Chains like zlib: start from 0, feed bytes, the result is the Ethernet FCS
// value with byte 0 of the FCS in bits 7:0.
unsigned int lq_crc32_byte(unsigned int crc, unsigned char data) {
  return (unsigned int)lq_zlib_crc32()(crc, &data, 1);
}

#ifdef __cplusplus
}
#endif
