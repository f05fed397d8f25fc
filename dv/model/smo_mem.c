/* Sparse byte-addressed memory shared by the testbench and the model */
#define _POSIX_C_SOURCE 200809L
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <ctype.h>

#include "smo_model.h"
#include "smo_mem.h"

#define PAGE_BITS 12
#define PAGE_SIZE (1 << PAGE_BITS)
#define ADDR_MASK 0xFFFFFFFFFFFFull

typedef struct page {
  uint64_t number;
  struct page *next;
  unsigned char bytes[PAGE_SIZE];
} page_t;

static page_t **table;
static size_t table_size;
static size_t page_count;

static size_t hash_page(uint64_t number, size_t size) {
  return (size_t)((number * 0x9E3779B97F4A7C15ull) >> 20) & (size - 1);
}

static page_t *find_page(uint64_t number) {
  page_t *p;

  if (!table) return NULL;
  for (p = table[hash_page(number, table_size)]; p; p = p->next)
    if (p->number == number) return p;
  return NULL;
}

static void grow_table(void) {
  size_t new_size = table_size ? table_size * 2 : 4096;
  page_t **new_table = (page_t **)calloc(new_size, sizeof(page_t *));
  size_t i;

  for (i = 0; i < table_size; i++) {
    page_t *p = table[i];
    while (p) {
      page_t *next = p->next;
      size_t h = hash_page(p->number, new_size);
      p->next = new_table[h];
      new_table[h] = p;
      p = next;
    }
  }
  free(table);
  table = new_table;
  table_size = new_size;
}

static page_t *make_page(uint64_t number) {
  page_t *p = find_page(number);
  size_t h;

  if (p) return p;
  if (page_count + 1 > table_size) grow_table();
  p = (page_t *)calloc(1, sizeof(page_t));
  p->number = number;
  h = hash_page(number, table_size);
  p->next = table[h];
  table[h] = p;
  page_count++;
  return p;
}

void smo_mem_clear(void) {
  size_t i;

  for (i = 0; i < table_size; i++) {
    page_t *p = table[i];
    while (p) {
      page_t *next = p->next;
      free(p);
      p = next;
    }
  }
  free(table);
  table = NULL;
  table_size = 0;
  page_count = 0;
}

void smo_mem_wr8(int64_t addr, unsigned char v) {
  uint64_t a = (uint64_t)addr & ADDR_MASK;
  make_page(a >> PAGE_BITS)->bytes[a & (PAGE_SIZE - 1)] = v;
}

unsigned char smo_mem_rd8(int64_t addr) {
  uint64_t a = (uint64_t)addr & ADDR_MASK;
  page_t *p = find_page(a >> PAGE_BITS);
  return p ? p->bytes[a & (PAGE_SIZE - 1)] : 0;
}

void smo_mem_read(uint64_t addr, void *buffer, size_t length) {
  unsigned char *out = (unsigned char *)buffer;

  while (length) {
    uint64_t a = addr & ADDR_MASK;
    size_t offset = (size_t)(a & (PAGE_SIZE - 1));
    size_t chunk = PAGE_SIZE - offset;
    page_t *p = find_page(a >> PAGE_BITS);

    if (chunk > length) chunk = length;
    if (p)
      memcpy(out, p->bytes + offset, chunk);
    else
      memset(out, 0, chunk);
    out += chunk;
    addr += chunk;
    length -= chunk;
  }
}

void smo_mem_write(uint64_t addr, const void *buffer, size_t length) {
  const unsigned char *in = (const unsigned char *)buffer;

  while (length) {
    uint64_t a = addr & ADDR_MASK;
    size_t offset = (size_t)(a & (PAGE_SIZE - 1));
    size_t chunk = PAGE_SIZE - offset;

    if (chunk > length) chunk = length;
    memcpy(make_page(a >> PAGE_BITS)->bytes + offset, in, chunk);
    in += chunk;
    addr += chunk;
    length -= chunk;
  }
}

uint64_t smo_mem_rd64(uint64_t addr) {
  unsigned char b[8];
  uint64_t v = 0;
  int i;

  smo_mem_read(addr, b, 8);
  for (i = 7; i >= 0; i--) v = (v << 8) | b[i];
  return v;
}

uint32_t smo_mem_rd32(uint64_t addr) { return (uint32_t)smo_mem_rd64(addr); }

/* Beat data: byte i of the beat is bits 8i+7:8i, word w holds bytes 4w..4w+3 */
void smo_mem_rd_beat(int64_t addr, smo_bitvec_t *data) {
  unsigned char b[64];
  int w;

  smo_mem_read((uint64_t)addr & ~63ull, b, 64);
  for (w = 0; w < 16; w++)
    data[w] = (uint32_t)b[4 * w] | ((uint32_t)b[4 * w + 1] << 8) | ((uint32_t)b[4 * w + 2] << 16) |
              ((uint32_t)b[4 * w + 3] << 24);
}

void smo_mem_wr_beat(int64_t addr, const smo_bitvec_t *data, const smo_bitvec_t *strb) {
  uint64_t base = (uint64_t)addr & ~63ull;
  page_t *p;
  int i;

  if (!(strb[0] | strb[1])) return;
  p = make_page((base & ADDR_MASK) >> PAGE_BITS);
  for (i = 0; i < 64; i++)
    if ((strb[i >> 5] >> (i & 31)) & 1)
      p->bytes[((base & ADDR_MASK) & (PAGE_SIZE - 1)) + i] = (unsigned char)(data[i >> 2] >> (8 * (i & 3)));
}

static int hex_value(int c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

/* Image lines: ADDR_HEX DATA_HEX, data bytes in memory order, '#' starts a comment */
int smo_mem_load(const char *path) {
  FILE *f = fopen(path, "r");
  char *line = NULL;
  size_t capacity = 0;
  long long total = 0;
  int bad = 0;

  if (!f) return -1;
  while (getline(&line, &capacity, f) >= 0) {
    char *s = line;
    char *hash = strchr(s, '#');
    uint64_t addr = 0;
    int digits = 0;

    if (hash) *hash = 0;
    while (isspace((unsigned char)*s)) s++;
    if (!*s) continue;
    if (s[0] == '0' && (s[1] == 'x' || s[1] == 'X')) s += 2;
    while (hex_value(*s) >= 0 || *s == '_') {
      if (*s != '_') {
        addr = (addr << 4) | (uint64_t)hex_value(*s);
        digits++;
      }
      s++;
    }
    if (!digits || !isspace((unsigned char)*s)) {
      bad = 1;
      break;
    }
    while (isspace((unsigned char)*s)) s++;
    if (s[0] == '0' && (s[1] == 'x' || s[1] == 'X')) s += 2;
    for (;;) {
      int high, low;
      while (*s == '_') s++;
      high = hex_value(*s);
      if (high < 0) break;
      low = hex_value(s[1]);
      if (low < 0) {
        bad = 1;
        break;
      }
      smo_mem_wr8((int64_t)addr++, (unsigned char)(high * 16 + low));
      total++;
      s += 2;
    }
    if (bad) break;
    while (isspace((unsigned char)*s)) s++;
    if (*s) {
      bad = 1;
      break;
    }
  }
  free(line);
  fclose(f);
  return bad ? -1 : (int)total;
}

/* Bytes of [addr, addr + length) in the image format, 64 a line */
int smo_mem_dump(const char *path, int64_t addr, int64_t length, int append) {
  FILE *f = fopen(path, append ? "a" : "w");
  uint64_t a = (uint64_t)addr & ADDR_MASK;
  int64_t done = 0;

  if (!f || length < 0) {
    if (f) fclose(f);
    return -1;
  }
  while (done < length) {
    int64_t count = length - done < 64 ? length - done : 64;
    int64_t i;
    fprintf(f, "%012llx ", (unsigned long long)(a + (uint64_t)done));
    for (i = 0; i < count; i++) fprintf(f, "%02x", smo_mem_rd8((int64_t)(a + (uint64_t)(done + i))));
    fputc('\n', f);
    done += count;
  }
  return fclose(f) == 0 ? (int)(length > 0x7FFFFFFF ? 0x7FFFFFFF : length) : -1;
}
