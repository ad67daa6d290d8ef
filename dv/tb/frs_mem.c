#include <stdint.h>
#include <stdio.h>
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

static unsigned slot_of(uint64_t number)
{
  return (unsigned)((number * 0x9E3779B97F4A7C15ull) >> 52) % BUCKETS;
}

static struct page *find_page_in(struct page **table, uint64_t number, int create)
{
  unsigned slot = slot_of(number);
  struct page *p;

  for (p = table[slot]; p; p = p->next)
    if (p->number == number)
      return p;
  if (!create)
    return NULL;
  p = (struct page *)calloc(1, sizeof *p);
  p->number = number;
  p->next = table[slot];
  table[slot] = p;
  return p;
}

static struct page *find_page(uint64_t number, int create)
{
  return find_page_in(bucket, number, create);
}

static void free_table(struct page **table)
{
  for (unsigned i = 0; i < BUCKETS; i++) {
    while (table[i]) {
      struct page *next = table[i]->next;
      free(table[i]);
      table[i] = next;
    }
  }
}

void frs_mem_clear(void)
{
  free_table(bucket);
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

/* snapshots of the backing store, compared later outside excluded ranges */

#define SNAPSHOTS 32
#define EXCLUSIONS 128

struct snapshot {
  int exclusions;
  uint64_t lo[EXCLUSIONS];
  uint64_t hi[EXCLUSIONS];
  struct page *table[BUCKETS];
};

static struct snapshot *snapshot[SNAPSHOTS];

int frs_mem_snap_take(void)
{
  struct snapshot *s;
  int handle = -1;

  for (int h = 0; h < SNAPSHOTS && handle < 0; h++)
    if (!snapshot[h])
      handle = h;
  if (handle < 0)
    return -1;
  s = (struct snapshot *)calloc(1, sizeof *s);
  for (unsigned i = 0; i < BUCKETS; i++)
    for (struct page *p = bucket[i]; p; p = p->next) {
      struct page *copy = (struct page *)malloc(sizeof *copy);
      memcpy(copy, p, sizeof *copy);
      copy->next = s->table[i];
      s->table[i] = copy;
    }
  snapshot[handle] = s;
  return handle;
}

void frs_mem_snap_free(int handle)
{
  if (handle < 0 || handle >= SNAPSHOTS || !snapshot[handle])
    return;
  free_table(snapshot[handle]->table);
  free(snapshot[handle]);
  snapshot[handle] = NULL;
}

/* returns -1 once the table of ranges is full, so that no range is dropped */
int frs_mem_snap_exclude(int handle, uint64_t addr, uint64_t bytes)
{
  struct snapshot *s;

  if (handle < 0 || handle >= SNAPSHOTS || !snapshot[handle])
    return -1;
  s = snapshot[handle];
  if (s->exclusions >= EXCLUSIONS)
    return -1;
  s->lo[s->exclusions] = addr;
  s->hi[s->exclusions] = addr + bytes;
  s->exclusions++;
  return 0;
}

static int word_differs(const struct page *now, const struct page *then, unsigned k)
{
  int written_now = now && now->written[k];
  int written_then = then && then->written[k];

  if (written_now != written_then)
    return 1;
  return written_now && now->word[k] != then->word[k];
}

static int compare_page(const struct snapshot *s, const struct page *now, const struct page *then,
                        int *reports)
{
  uint64_t number = now ? now->number : then->number;
  uint64_t page_lo = number << (PAGE_WORDS_LOG + 3);
  uint64_t page_hi = page_lo + 8ull * PAGE_WORDS;
  int near[EXCLUSIONS];
  int nears = 0;
  int changed = 0;

  if (now && then && !memcmp(now->written, then->written, sizeof now->written) &&
      !memcmp(now->word, then->word, sizeof now->word))
    return 0;
  for (int e = 0; e < s->exclusions; e++)
    if (s->lo[e] < page_hi && page_lo < s->hi[e])
      near[nears++] = e;
  for (unsigned k = 0; k < PAGE_WORDS; k++) {
    uint64_t addr = page_lo + 8ull * k;
    int excluded = 0;
    if (!word_differs(now, then, k))
      continue;
    for (int e = 0; e < nears && !excluded; e++)
      excluded = addr >= s->lo[near[e]] && addr < s->hi[near[e]];
    if (excluded)
      continue;
    if (*reports > 0) {
      printf("  word at %010llx changed from %016llx%s to %016llx%s\n", (unsigned long long)addr,
             (unsigned long long)(then ? then->word[k] : 0),
             then && then->written[k] ? "" : " (unwritten)",
             (unsigned long long)(now ? now->word[k] : 0),
             now && now->written[k] ? "" : " (unwritten)");
      (*reports)--;
    }
    changed++;
  }
  return changed;
}

/* words that changed since the snapshot outside its excluded ranges */
int frs_mem_snap_diff(int handle, int reports)
{
  struct snapshot *s;
  int changed = 0;

  if (handle < 0 || handle >= SNAPSHOTS || !snapshot[handle])
    return -1;
  s = snapshot[handle];
  for (unsigned i = 0; i < BUCKETS; i++) {
    for (struct page *p = bucket[i]; p; p = p->next)
      changed += compare_page(s, p, find_page_in(s->table, p->number, 0), &reports);
    for (struct page *p = s->table[i]; p; p = p->next)
      if (!find_page(p->number, 0))
        changed += compare_page(s, NULL, p, &reports);
  }
  fflush(stdout);
  return changed;
}

static void forget_in(struct page **table, uint64_t addr, uint64_t bytes)
{
  uint64_t first = addr >> 3;
  uint64_t last = (addr + bytes + 7) >> 3;

  for (uint64_t index = first; index < last;) {
    uint64_t number = index >> PAGE_WORDS_LOG;
    uint64_t page_end = (number + 1) << PAGE_WORDS_LOG;
    uint64_t stop = last < page_end ? last : page_end;
    struct page *p = find_page_in(table, number, 0);
    if (p) {
      int any = 0;
      for (uint64_t k = index; k < stop; k++)
        p->written[k & (PAGE_WORDS - 1)] = 0;
      for (unsigned k = 0; k < PAGE_WORDS && !any; k++)
        any = p->written[k];
      if (!any) {
        struct page **link = &table[slot_of(number)];
        while (*link != p)
          link = &(*link)->next;
        *link = p->next;
        free(p);
      }
    }
    index = stop;
  }
}

/* Words of a finished job go back to unwritten, in the store and in every
   snapshot alike, so that long streams stay small. */
void frs_mem_forget(uint64_t addr, uint64_t bytes)
{
  forget_in(bucket, addr, bytes);
  for (int h = 0; h < SNAPSHOTS; h++)
    if (snapshot[h])
      forget_in(snapshot[h]->table, addr, bytes);
}

#ifdef __cplusplus
}
#endif
