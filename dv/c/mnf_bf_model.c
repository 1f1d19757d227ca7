/* Bit-flipping decoder reference model and codeword source */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "mnf_bf_model.h"
#include "mnf_ldpc_tables.h"

#define CIRC_WORDS (LDPC_CIRC / 64)
#define CHECK_BITS (LDPC_ROWS * LDPC_CIRC)
#define CHECK_WORDS (CHECK_BITS / 64)
#define PARITY_COLS (LDPC_COLS - LDPC_INFO_COLS)
#define GROUPS (LDPC_COLS / 4)
#define SYNDROME_DELAY 4
#define SECTORS 8
#define SECTOR_BYTES 512
#define SLOT_BYTES 16
#define FIRMWARE_BYTES 12
#define META_BYTE 4096
#define WORD_BYTES 32
#define FLIPS_MAX 4095

typedef struct {
  uint64_t w[CIRC_WORDS];
} circ_t;

typedef struct {
  int weight;
  int row[4];
  int shift[4];
} column_t;

typedef struct {
  circ_t sent[LDPC_COLS];
  circ_t received[LDPC_COLS];
  circ_t decided[LDPC_COLS];
  int level;
} slot_t;

static column_t columns[LDPC_COLS];
static uint64_t *parity_inverse;
static uint64_t rng_state;
static slot_t slots[MNF_BF_SLOTS];

/* Random numbers */
static uint64_t next_random(void) {
  uint64_t z;

  rng_state += 0x9e3779b97f4a7c15ull;
  z = rng_state;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static double next_uniform(void) { return (double)(next_random() >> 11) * (1.0 / 9007199254740992.0); }

static int next_below(int limit) { return (int)(next_random() % (uint64_t)limit); }

/* Circulant arithmetic */
static circ_t rotr(const circ_t *x, int shift) {
  circ_t out;
  int word_shift = (shift >> 6) & (CIRC_WORDS - 1);
  int bit_shift = shift & 63;
  int i;

  for (i = 0; i < CIRC_WORDS; i++) {
    uint64_t low = x->w[(i + word_shift) & (CIRC_WORDS - 1)];
    uint64_t high = x->w[(i + word_shift + 1) & (CIRC_WORDS - 1)];
    out.w[i] = bit_shift ? (low >> bit_shift) | (high << (64 - bit_shift)) : low;
  }
  return out;
}

static void xor_into(circ_t *dst, const circ_t *src) {
  int i;

  for (i = 0; i < CIRC_WORDS; i++) dst->w[i] ^= src->w[i];
}

static int circ_zero(const circ_t *x) {
  int i;

  for (i = 0; i < CIRC_WORDS; i++)
    if (x->w[i]) return 0;
  return 1;
}

static int circ_popcount(const circ_t *x) {
  int i, count = 0;

  for (i = 0; i < CIRC_WORDS; i++) count += __builtin_popcountll(x->w[i]);
  return count;
}

static int get_bit(const circ_t *x, int bit) { return (int)((x->w[bit >> 6] >> (bit & 63)) & 1); }

static void flip_bit(circ_t *x, int bit) { x->w[bit >> 6] ^= 1ull << (bit & 63); }

static void syndrome(const circ_t *x, circ_t *rows, int col_count) {
  int j, e;

  memset(rows, 0, sizeof(circ_t) * LDPC_ROWS);
  for (j = 0; j < col_count; j++) {
    for (e = 0; e < columns[j].weight; e++) {
      circ_t term = rotr(&x[j], columns[j].shift[e]);
      xor_into(&rows[columns[j].row[e]], &term);
    }
  }
}

static int syndrome_zero(const circ_t *rows) {
  int r;

  for (r = 0; r < LDPC_ROWS; r++)
    if (!circ_zero(&rows[r])) return 0;
  return 1;
}

/* Codeword bytes */
static uint8_t get_byte(const circ_t *x, int byte) {
  const circ_t *word = &x[byte / WORD_BYTES];
  int offset = byte % WORD_BYTES;

  return (uint8_t)(word->w[offset / 8] >> (8 * (offset % 8)));
}

static void set_byte(circ_t *x, int byte, uint8_t value) {
  circ_t *word = &x[byte / WORD_BYTES];
  int offset = byte % WORD_BYTES;
  int shift = 8 * (offset % 8);

  word->w[offset / 8] &= ~(0xffull << shift);
  word->w[offset / 8] |= (uint64_t)value << shift;
}

static uint32_t sector_crc(const circ_t *x, int sector) {
  uint8_t bytes[SECTOR_BYTES + FIRMWARE_BYTES];
  int i;

  for (i = 0; i < SECTOR_BYTES; i++) bytes[i] = get_byte(x, sector * SECTOR_BYTES + i);
  for (i = 0; i < FIRMWARE_BYTES; i++) bytes[SECTOR_BYTES + i] = get_byte(x, META_BYTE + sector * SLOT_BYTES + i);
  return (uint32_t)crc32(crc32(0L, Z_NULL, 0), bytes, sizeof(bytes));
}

static uint32_t stored_crc(const circ_t *x, int sector) {
  int base = META_BYTE + sector * SLOT_BYTES + FIRMWARE_BYTES;
  uint32_t value = 0;
  int i;

  for (i = 0; i < 4; i++) value |= (uint32_t)get_byte(x, base + i) << (8 * i);
  return value;
}

/* Table and dense parity inverse */
static int load_columns(void) {
  int j, e;

  for (j = 0; j < LDPC_COLS; j++) {
    columns[j].weight = 0;
    for (e = 0; e < 4; e++) {
      uint16_t entry = LDPC_COL[j][e];
      if (!(entry & 0x1000)) continue;
      if (((entry >> 8) & 0xf) >= LDPC_ROWS) return -1;
      columns[j].row[columns[j].weight] = (entry >> 8) & 0xf;
      columns[j].shift[columns[j].weight] = entry & 0xff;
      columns[j].weight++;
    }
    if (columns[j].weight != (j < LDPC_INFO_COLS ? 4 : 3)) return -1;
  }
  return 0;
}

/* Gauss-Jordan on [Hp | I] leaves Hp^-1 in the right half. Row index is
   block row * 256 + check bit, column index is parity column * 256 + bit. */
static int build_parity_inverse(void) {
  const int stride = 2 * CHECK_WORDS;
  uint64_t *matrix = (uint64_t *)calloc((size_t)CHECK_BITS * stride, sizeof(uint64_t));
  int m, e, i, c, r, k;

  if (!matrix) return -1;

  for (m = 0; m < PARITY_COLS; m++) {
    const column_t *col = &columns[LDPC_INFO_COLS + m];
    for (e = 0; e < col->weight; e++) {
      for (i = 0; i < LDPC_CIRC; i++) {
        int row = col->row[e] * LDPC_CIRC + i;
        int bit = m * LDPC_CIRC + (i + col->shift[e]) % LDPC_CIRC;
        matrix[(size_t)row * stride + bit / 64] ^= 1ull << (bit % 64);
      }
    }
  }
  for (r = 0; r < CHECK_BITS; r++) matrix[(size_t)r * stride + CHECK_WORDS + r / 64] |= 1ull << (r % 64);

  for (c = 0; c < CHECK_BITS; c++) {
    uint64_t mask = 1ull << (c % 64);
    uint64_t *pivot;
    int found = -1;

    for (r = c; r < CHECK_BITS; r++) {
      if (matrix[(size_t)r * stride + c / 64] & mask) {
        found = r;
        break;
      }
    }
    if (found < 0) {
      free(matrix);
      return -1;
    }
    if (found != c) {
      for (k = 0; k < stride; k++) {
        uint64_t t = matrix[(size_t)c * stride + k];
        matrix[(size_t)c * stride + k] = matrix[(size_t)found * stride + k];
        matrix[(size_t)found * stride + k] = t;
      }
    }
    pivot = &matrix[(size_t)c * stride];
    for (r = 0; r < CHECK_BITS; r++) {
      uint64_t *row = &matrix[(size_t)r * stride];
      if (r == c || !(row[c / 64] & mask)) continue;
      for (k = c / 64; k < stride; k++) row[k] ^= pivot[k];
    }
  }

  parity_inverse = (uint64_t *)malloc((size_t)CHECK_BITS * CHECK_WORDS * sizeof(uint64_t));
  if (!parity_inverse) {
    free(matrix);
    return -1;
  }
  for (r = 0; r < CHECK_BITS; r++)
    memcpy(&parity_inverse[(size_t)r * CHECK_WORDS], &matrix[(size_t)r * stride + CHECK_WORDS],
           CHECK_WORDS * sizeof(uint64_t));
  free(matrix);
  return 0;
}

/* Parity columns whose syndrome is the given check vector */
static void solve_parity(const uint64_t *checks, circ_t *parity) {
  int b, k;

  memset(parity, 0, sizeof(circ_t) * PARITY_COLS);
  for (b = 0; b < CHECK_BITS; b++) {
    const uint64_t *row = &parity_inverse[(size_t)b * CHECK_WORDS];
    uint64_t acc = 0;
    for (k = 0; k < CHECK_WORDS; k++) acc ^= row[k] & checks[k];
    if (__builtin_parityll(acc)) flip_bit(&parity[b / LDPC_CIRC], b % LDPC_CIRC);
  }
}

static void encode(circ_t *x) {
  circ_t rows[LDPC_ROWS];
  uint64_t flat[CHECK_WORDS];
  int r, k;

  syndrome(x, rows, LDPC_INFO_COLS);
  for (r = 0; r < LDPC_ROWS; r++)
    for (k = 0; k < CIRC_WORDS; k++) flat[r * CIRC_WORDS + k] = rows[r].w[k];
  solve_parity(flat, &x[LDPC_INFO_COLS]);
}

int mnf_bf_model_init(int seed) {
  circ_t probe[LDPC_COLS];
  circ_t rows[LDPC_ROWS];
  int j, k;

  rng_state = 0x6d6e665f62660000ull ^ (uint64_t)(uint32_t)seed;
  if (load_columns()) return -1;
  if (!parity_inverse && build_parity_inverse()) return -2;

  /* Encoder self-check on one random word */
  for (j = 0; j < LDPC_INFO_COLS; j++)
    for (k = 0; k < CIRC_WORDS; k++) probe[j].w[k] = next_random();
  encode(probe);
  syndrome(probe, rows, LDPC_COLS);
  return syndrome_zero(rows) ? 0 : -3;
}

/* Codeword source. With error_count >= 0 exactly that many distinct bits are
   flipped, otherwise every bit flips with probability rber. crc_fault sectors
   get one flipped bit after their CRC is computed but before encoding, so the
   codeword stays valid with a wrong CRC. */
int mnf_bf_model_build(int slot, double rber, int error_count, int crc_fault) {
  slot_t *s = &slots[slot];
  circ_t rows[LDPC_ROWS];
  int j, k, sector, errors = 0;

  for (j = 0; j < LDPC_INFO_COLS; j++)
    for (k = 0; k < CIRC_WORDS; k++) s->sent[j].w[k] = next_random();

  for (sector = 0; sector < SECTORS; sector++) {
    uint32_t crc = sector_crc(s->sent, sector);
    for (k = 0; k < 4; k++)
      set_byte(s->sent, META_BYTE + sector * SLOT_BYTES + FIRMWARE_BYTES + k, (uint8_t)(crc >> (8 * k)));
  }

  if (crc_fault > SECTORS) crc_fault = SECTORS;
  while (crc_fault > 0) {
    sector = next_below(SECTORS);
    if (sector_crc(s->sent, sector) != stored_crc(s->sent, sector)) continue;
    k = next_below((SECTOR_BYTES + SLOT_BYTES) * 8);
    if (k < SECTOR_BYTES * 8) flip_bit(s->sent, sector * SECTOR_BYTES * 8 + k);
    else flip_bit(s->sent, (META_BYTE + sector * SLOT_BYTES) * 8 + k - SECTOR_BYTES * 8);
    crc_fault--;
  }

  encode(s->sent);
  syndrome(s->sent, rows, LDPC_COLS);
  if (!syndrome_zero(rows)) return -1;

  memcpy(s->received, s->sent, sizeof(s->sent));
  if (error_count >= 0) {
    while (errors < error_count) {
      int bit = next_below(LDPC_COLS * LDPC_CIRC);
      if (get_bit(&s->received[bit / LDPC_CIRC], bit % LDPC_CIRC) !=
          get_bit(&s->sent[bit / LDPC_CIRC], bit % LDPC_CIRC))
        continue;
      flip_bit(&s->received[bit / LDPC_CIRC], bit % LDPC_CIRC);
      errors++;
    }
  } else if (rber > 0.0) {
    for (k = 0; k < LDPC_COLS * LDPC_CIRC; k++) {
      if (next_uniform() < rber) {
        flip_bit(&s->received[k / LDPC_CIRC], k % LDPC_CIRC);
        errors++;
      }
    }
  }
  memcpy(s->decided, s->received, sizeof(s->received));
  return errors;
}

static void to_dpi(const circ_t *x, svBitVecVal *data) {
  int k;

  for (k = 0; k < CIRC_WORDS; k++) {
    data[2 * k] = (svBitVecVal)(uint32_t)x->w[k];
    data[2 * k + 1] = (svBitVecVal)(uint32_t)(x->w[k] >> 32);
  }
}

void mnf_bf_model_word(int slot, int word, svBitVecVal *data) { to_dpi(&slots[slot].received[word], data); }

void mnf_bf_model_decided(int slot, int word, svBitVecVal *data) { to_dpi(&slots[slot].decided[word], data); }

/* Changes the parity columns of the received word so that its syndrome gains
   count distinct unsatisfied checks. A lone unsatisfied check leaves u <= 1 on
   every bit, so the decoder stalls and stops on the level 2 rule. Random bit
   errors practically never do that. */
int mnf_bf_model_add_checks(int slot, int count) {
  slot_t *s = &slots[slot];
  uint64_t checks[CHECK_WORDS];
  circ_t parity[PARITY_COLS];
  int added = 0, changed = 0, m;

  memset(checks, 0, sizeof(checks));
  while (added < count && added < CHECK_BITS) {
    int bit = next_below(CHECK_BITS);
    if (checks[bit / 64] & (1ull << (bit % 64))) continue;
    checks[bit / 64] |= 1ull << (bit % 64);
    added++;
  }
  solve_parity(checks, parity);
  for (m = 0; m < PARITY_COLS; m++) {
    xor_into(&s->received[LDPC_INFO_COLS + m], &parity[m]);
    changed += circ_popcount(&parity[m]);
  }
  memcpy(s->decided, s->received, sizeof(s->received));
  return changed;
}

int mnf_bf_model_level(int slot) { return slots[slot].level; }

int mnf_bf_model_corrected(int slot) {
  return memcmp(slots[slot].decided, slots[slot].sent, sizeof(slots[slot].sent)) == 0;
}

/* Flip decision of one column against one syndrome snapshot */
static circ_t column_flips(int j, const circ_t *rows, const circ_t *x, const circ_t *y, int level) {
  const column_t *col = &columns[j];
  circ_t at_least[5], flips;
  int e, k, threshold;

  memset(at_least, 0, sizeof(at_least));
  memset(&at_least[0], 0xff, sizeof(circ_t));

  /* Bit k sees check (k - s) of row r, which is rotr(S_r, 256 - s) */
  for (e = 0; e < col->weight; e++) {
    circ_t seen = rotr(&rows[col->row[e]], (LDPC_CIRC - col->shift[e]) % LDPC_CIRC);
    for (k = 0; k < CIRC_WORDS; k++) {
      at_least[4].w[k] |= at_least[3].w[k] & seen.w[k];
      at_least[3].w[k] |= at_least[2].w[k] & seen.w[k];
      at_least[2].w[k] |= at_least[1].w[k] & seen.w[k];
      at_least[1].w[k] |= seen.w[k];
    }
  }

  threshold = col->weight - level;
  if (threshold < 2) threshold = 2;

  for (k = 0; k < CIRC_WORDS; k++) {
    uint64_t disagree = x->w[k] ^ y->w[k];
    flips.w[k] = at_least[2].w[k] & (at_least[threshold].w[k] | (disagree & at_least[threshold - 1].w[k]));
  }
  return flips;
}

void mnf_bf_model_decode(int slot, int max_iter, int crc_en, int *pass, int *synz, int *iter, int *flips,
                         int *crcok) {
  static circ_t update[GROUPS][LDPC_ROWS];
  slot_t *s = &slots[slot];
  circ_t *x = s->decided;
  const circ_t *y = s->received;
  circ_t rows[LDPC_ROWS];
  long flip_total = 0;
  int iterations = 0;
  int level = 0;
  int flipped = 0;
  int t, g, p, e, sector, mask;

  memcpy(x, y, sizeof(s->received));
  syndrome(x, rows, LDPC_COLS);

  if (!syndrome_zero(rows) && max_iter > 0) {
    for (t = 1; t <= max_iter; t++) {
      if (t == 2 || (t > 2 && !flipped)) level = level < 2 ? level + 1 : 2;
      flipped = 0;
      memset(update, 0, sizeof(update));

      for (g = 0; g < GROUPS; g++) {
        circ_t group_flips[4];

        if (g >= SYNDROME_DELAY) {
          for (e = 0; e < LDPC_ROWS; e++) xor_into(&rows[e], &update[g - SYNDROME_DELAY][e]);
        }
        for (p = 0; p < 4; p++) group_flips[p] = column_flips(4 * g + p, rows, &x[4 * g + p], &y[4 * g + p], level);

        for (p = 0; p < 4; p++) {
          const column_t *col = &columns[4 * g + p];
          if (circ_zero(&group_flips[p])) continue;
          xor_into(&x[4 * g + p], &group_flips[p]);
          flip_total += circ_popcount(&group_flips[p]);
          flipped = 1;
          for (e = 0; e < col->weight; e++) {
            circ_t term = rotr(&group_flips[p], col->shift[e]);
            xor_into(&update[g][col->row[e]], &term);
          }
        }
      }
      for (g = GROUPS - SYNDROME_DELAY; g < GROUPS; g++)
        for (e = 0; e < LDPC_ROWS; e++) xor_into(&rows[e], &update[g][e]);

      iterations = t;
      if (syndrome_zero(rows)) break;
      if (!flipped && level == 2) break;
    }
  }

  mask = 0xff;
  if (crc_en) {
    mask = 0;
    for (sector = 0; sector < SECTORS; sector++)
      if (sector_crc(x, sector) == stored_crc(x, sector)) mask |= 1 << sector;
  }

  s->level = level;
  *synz = syndrome_zero(rows);
  *pass = *synz && mask == 0xff;
  *iter = iterations;
  *flips = flip_total > FLIPS_MAX ? FLIPS_MAX : (int)flip_total;
  *crcok = mask;
}

/* Received word from outside, one 256-bit word at a time */
void mnf_bf_model_load(int slot, int word, const svBitVecVal *data) {
  slot_t *s = &slots[slot];
  int k;

  for (k = 0; k < CIRC_WORDS; k++)
    s->received[word].w[k] = (uint64_t)(uint32_t)data[2 * k] | ((uint64_t)(uint32_t)data[2 * k + 1] << 32);
  s->sent[word] = s->received[word];
  s->decided[word] = s->received[word];
}
