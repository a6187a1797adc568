/* zlib references for the warp CRC test */

#include <dlfcn.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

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
            fprintf(stderr, "warp_ref: zlib's crc32 is not available\n");
            exit(1);
        }
    }
    return function(crc, buf, len);
}

static void unpack(unsigned char *bytes, unsigned int w0, unsigned int w1, unsigned int w2,
                   unsigned int w3)
{
    uint32_t words[4] = {w0, w1, w2, w3};

    for (int index = 0; index < 16; index++)
        bytes[index] = (unsigned char)(words[index / 4] >> (8 * (index % 4)));
}

/* Continue a frame CRC over the first len bytes of a beat */
unsigned int warp_ref_crc(unsigned int crc, unsigned int w0, unsigned int w1, unsigned int w2,
                          unsigned int w3, int len)
{
    unsigned char bytes[16];

    unpack(bytes, w0, w1, w2, w3);
    return (unsigned int)zlib_crc32((uLong)crc, bytes, (uInt)len);
}

/* CRC of one signature message: address bits 39:4 in five bytes, then the beat */
unsigned int warp_ref_signature(unsigned long long line, unsigned int w0, unsigned int w1,
                                unsigned int w2, unsigned int w3)
{
    unsigned char bytes[21];

    for (int index = 0; index < 5; index++)
        bytes[index] = (unsigned char)(line >> (8 * index));
    unpack(bytes + 5, w0, w1, w2, w3);
    return (unsigned int)zlib_crc32(0, bytes, 21);
}

#ifdef __cplusplus
}
#endif
