// memcpy: copy loops of the kind a C library runs: 64-bit word copy, byte copy with
// unaligned source and destination, and a fill; each checked by a compare loop.
#include "case.h"

#define BYTES 2048
static u64 src[BYTES / 8];
static u64 dst[BYTES / 8];
static u8 bsrc[BYTES / 2 + 8];
static u8 bdst[BYTES / 2 + 8];

static void copy_words(u64 *d, const u64 *s, u32 n)
{
  for (u32 i = 0; i < n; i++) d[i] = s[i];
}

static void copy_bytes(u8 *d, const u8 *s, u32 n)
{
  while (n--) *d++ = *s++;
}

static void fill_bytes(u8 *d, u8 v, u32 n)
{
  for (u32 i = 0; i < n; i++) d[i] = v;
}

int main(void)
{
  u32 s = 0xABCDu;
  for (u32 i = 0; i < BYTES / 8; i++) src[i] = ((u64)case_rand(&s) << 32) | case_rand(&s);
  for (u32 i = 0; i < sizeof(bsrc); i++) bsrc[i] = (u8)case_rand(&s);
  copy_words(dst, src, BYTES / 8);
  for (u32 i = 0; i < BYTES / 8; i++) {
    if (dst[i] != src[i]) return 1;
  }
  copy_bytes(bdst + 3, bsrc + 1, BYTES / 2);
  for (u32 i = 0; i < BYTES / 2; i++) {
    if (bdst[i + 3] != bsrc[i + 1]) return 2;
  }
  fill_bytes(bdst, 0x5A, BYTES / 4);
  for (u32 i = 0; i < BYTES / 4; i++) {
    if (bdst[i] != 0x5A) return 3;
  }
  return 0;
}
