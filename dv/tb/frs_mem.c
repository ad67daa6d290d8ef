#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "frs_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define PAGE_WORDS_LOG 12
#define PAGE_WORDS (1u << PAGE_WORDS_LOG)
#define BUCKETS 4096u

struct page {
  uint64_t number;
  struct page *next;
  uint8_t written[PAGE_WORDS];
  uint64_t word[PAGE_WORDS];
};

static struct page *bucket[BUCKETS];

/* never-written words read as a marker that carries the address */
static uint64_t unwritten(uint64_t addr)
{
  return 0xA5A5000000000000ull | (addr & 0xFFFFFFFFFFull);
}

static struct page *find_page(uint64_t number, int create)
{
  unsigned slot = (unsigned)((number * 0x9E3779B97F4A7C15ull) >> 52) % BUCKETS;
  struct page *p;

  for (p = bucket[slot]; p; p = p->next)
    if (p->number == number)
      return p;
  if (!create)
    return NULL;
  p = (struct page *)calloc(1, sizeof *p);
  p->number = number;
  p->next = bucket[slot];
  bucket[slot] = p;
  return p;
}

void frs_mem_clear(void)
{
  for (unsigned i = 0; i < BUCKETS; i++) {
    while (bucket[i]) {
      struct page *next = bucket[i]->next;
      free(bucket[i]);
      bucket[i] = next;
    }
  }
}

uint64_t frs_mem_rd64(uint64_t addr)
{
  uint64_t index = addr >> 3;
  struct page *p = find_page(index >> PAGE_WORDS_LOG, 0);
  unsigned offset = (unsigned)(index & (PAGE_WORDS - 1));

  if (!p || !p->written[offset])
    return unwritten(addr & ~7ull);
  return p->word[offset];
}

void frs_mem_wr64(uint64_t addr, uint64_t value)
{
  uint64_t index = addr >> 3;
  struct page *p = find_page(index >> PAGE_WORDS_LOG, 1);
  unsigned offset = (unsigned)(index & (PAGE_WORDS - 1));

  p->word[offset] = value;
  p->written[offset] = 1;
}

int frs_mem_written(uint64_t addr)
{
  uint64_t index = addr >> 3;
  struct page *p = find_page(index >> PAGE_WORDS_LOG, 0);
  return p && p->written[index & (PAGE_WORDS - 1)];
}

void frs_mem_rd_beat(uint64_t addr, uint64_t *w0, uint64_t *w1, uint64_t *w2, uint64_t *w3)
{
  addr &= ~31ull;
  *w0 = frs_mem_rd64(addr);
  *w1 = frs_mem_rd64(addr + 8);
  *w2 = frs_mem_rd64(addr + 16);
  *w3 = frs_mem_rd64(addr + 24);
}

void frs_mem_wr_beat(uint64_t addr, uint64_t w0, uint64_t w1, uint64_t w2, uint64_t w3,
                     unsigned strb)
{
  uint64_t data[4] = {w0, w1, w2, w3};

  addr &= ~31ull;
  for (int w = 0; w < 4; w++) {
    unsigned lanes = (strb >> (8 * w)) & 0xFFu;
    uint64_t mask = 0;
    if (!lanes)
      continue;
    for (int b = 0; b < 8; b++)
      if (lanes & (1u << b))
        mask |= 0xFFull << (8 * b);
    frs_mem_wr64(addr + 8 * w, (frs_mem_rd64(addr + 8 * w) & ~mask) | (data[w] & mask));
  }
}

void frs_mem_fill(uint64_t addr, uint64_t words, uint64_t value)
{
  for (uint64_t k = 0; k < words; k++)
    frs_mem_wr64(addr + 8 * k, value ^ k);
}

/* input image of a model job: limb i, word k at addr + 8 (N i + k) */
int frs_mem_load_input(int job, uint64_t addr)
{
  int lvl = frs_m_job_lvl(job);
  int log_n = frs_m_job_log_n(job);
  uint64_t n;

  if (lvl < 1 || log_n < 0)
    return -1;
  n = 1ull << log_n;
  for (int i = 0; i < lvl; i++)
    for (uint64_t k = 0; k < n; k++)
      frs_mem_wr64(addr + 8 * (n * (uint64_t)i + k), frs_m_job_in_word(job, i, (int)k));
  return 0;
}

#ifdef __cplusplus
}
#endif
