// fsm: table-driven state machine that tokenizes a 2 KiB text (identifiers, numbers,
// operators, blanks) through a state x character-class transition table, counting tokens of
// each kind; checked against counts from a direct switch-based scan.
#include "case.h"

#define TEXT_LEN 2048
enum { CL_ALPHA, CL_DIGIT, CL_OP, CL_BLANK, NUM_CLASSES };
enum { ST_IDLE, ST_IDENT, ST_NUMBER, ST_OP, NUM_STATES };

static u8 text[TEXT_LEN];
static u8 char_class[256];
static const u8 next_state[NUM_STATES][NUM_CLASSES] = {
  /* idle   */ {ST_IDENT, ST_NUMBER, ST_OP, ST_IDLE},
  /* ident  */ {ST_IDENT, ST_IDENT, ST_OP, ST_IDLE},
  /* number */ {ST_IDENT, ST_NUMBER, ST_OP, ST_IDLE},
  /* op     */ {ST_IDENT, ST_NUMBER, ST_OP, ST_IDLE},
};
// A token of kind next_state starts when the state changes to it (or at each operator).
static u32 count_tab[NUM_STATES];
static u32 count_ref[NUM_STATES];

static void make_text(void)
{
  static const char alphabet[] = "abcxyz_019+-*/ =";
  u32 s = 0xF00Du;
  for (int i = 0; i < TEXT_LEN; i++) text[i] = (u8)alphabet[case_rand(&s) & 15];
  for (int c = 0; c < 256; c++) char_class[c] = CL_BLANK;
  for (int c = 'a'; c <= 'z'; c++) char_class[c] = CL_ALPHA;
  char_class['_'] = CL_ALPHA;
  for (int c = '0'; c <= '9'; c++) char_class[c] = CL_DIGIT;
  char_class['+'] = CL_OP;
  char_class['-'] = CL_OP;
  char_class['*'] = CL_OP;
  char_class['/'] = CL_OP;
  char_class['='] = CL_OP;
}

static void scan_table(void)
{
  u8 st = ST_IDLE;
  for (int i = 0; i < TEXT_LEN; i++) {
    u8 nx = next_state[st][char_class[text[i]]];
    if (nx != st || nx == ST_OP) count_tab[nx]++;
    st = nx;
  }
}

static void scan_switch(void)
{
  int st = ST_IDLE;
  for (int i = 0; i < TEXT_LEN; i++) {
    u8 c = text[i];
    int nx;
    if ((c >= 'a' && c <= 'z') || c == '_') nx = ST_IDENT;
    else if (c >= '0' && c <= '9') nx = (st == ST_IDENT) ? ST_IDENT : ST_NUMBER;
    else if (c == '+' || c == '-' || c == '*' || c == '/' || c == '=') nx = ST_OP;
    else nx = ST_IDLE;
    if (nx != st || nx == ST_OP) count_ref[nx]++;
    st = nx;
  }
}

int main(void)
{
  make_text();
  scan_table();
  scan_switch();
  for (int k = 0; k < NUM_STATES; k++) {
    if (count_tab[k] != count_ref[k]) return 1 + k;
  }
  return 0;
}
