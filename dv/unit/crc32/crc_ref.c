/* zlib reference for the CRC-32 unit test */

#include <dlfcn.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <zlib.h>

typedef uLong (*crc32_fn)(uLong crc, const Bytef *buf, uInt len);

/* The simulator links no libraries, so take crc32 from the shared zlib at run time */
static uLong zlib_crc32(uLong crc, const Bytef *buf, uInt len)
{
    static crc32_fn function;

    if (!function) {
        void *library = dlopen("libz.so.1", RTLD_NOW);
        if (library)
            function = (crc32_fn)dlsym(library, "crc32");
        if (!function) {
            fprintf(stderr, "crc_ref: zlib's crc32 is not available\n");
            exit(1);
        }
    }
    return function(crc, buf, len);
}

/* Continue a zlib CRC over the first len bytes of a beat, byte 0 in bits 7:0 of w0 */
#ifdef __cplusplus
extern "C"
#endif
unsigned int crc_ref_beat(unsigned int crc, unsigned int w0, unsigned int w1, unsigned int w2,
                          unsigned int w3, int len)
{
    uint32_t words[4] = {w0, w1, w2, w3};
    unsigned char bytes[16];

    for (int index = 0; index < 16; index++)
        bytes[index] = (unsigned char)(words[index / 4] >> (8 * (index % 4)));
    return (unsigned int)zlib_crc32((uLong)crc, bytes, (uInt)len);
}
