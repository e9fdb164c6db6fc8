// crc32: table-driven CRC-32 (IEEE 802.3, reflected, polynomial 0xEDB88320) over a 1.5 KiB
// buffer; the first 256 bytes are checked against the bitwise form, and the table against
// the standard check value of "123456789".
#include "case.h"

#define CRC_LEN 1536
static u8 buf[CRC_LEN];
static u32 table[256];

static void make_table(void)
{
  for (u32 n = 0; n < 256; n++) {
    u32 c = n;
    for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
    table[n] = c;
  }
}

static u32 crc_table(const u8 *p, u32 len)
{
  u32 c = 0xFFFFFFFFu;
  for (u32 i = 0; i < len; i++) c = table[(c ^ p[i]) & 0xFF] ^ (c >> 8);
  return c ^ 0xFFFFFFFFu;
}

static u32 crc_bitwise(const u8 *p, u32 len)
{
  u32 c = 0xFFFFFFFFu;
  for (u32 i = 0; i < len; i++) {
    c ^= p[i];
    for (int k = 0; k < 8; k++) c = (c >> 1) ^ (0xEDB88320u & (0u - (c & 1)));
  }
  return c ^ 0xFFFFFFFFu;
}

volatile u32 crc_result;

int main(void)
{
  u32 s = 0x12345678u;
  static const u8 check[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  make_table();
  if (crc_table(check, 9) != 0xCBF43926u) return 1;  // the standard check value
  for (u32 i = 0; i < CRC_LEN; i++) buf[i] = (u8)case_rand(&s);
  crc_result = crc_table(buf, CRC_LEN);
  // The bitwise form runs over the first 256 bytes only, to bound the run length.
  if (crc_table(buf, 256) != crc_bitwise(buf, 256)) return 2;
  return 0;
}
