#include <stdlib.h>
#include <string.h>

#include "mpf_model.h"

uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// map

void map_clear(map_t *map) {
  free(map->keys);
  free(map->values);
  memset(map, 0, sizeof(*map));
}

uint64_t *map_find(map_t *map, uint64_t key) {
  if (map->size == 0) return NULL;
  uint64_t mask = map->size - 1;
  for (uint64_t i = mix64(key) & mask;; i = (i + 1) & mask) {
    if (map->keys[i] == key) return &map->values[i];
    if (map->keys[i] == 0) return NULL;
  }
}

static void map_grow(map_t *map) {
  map_t bigger = {0};
  bigger.size = map->size ? map->size * 2 : 1024;
  bigger.keys = (uint64_t *)calloc(bigger.size, sizeof(uint64_t));
  bigger.values = (uint64_t *)calloc(bigger.size, sizeof(uint64_t));
  for (uint64_t i = 0; i < map->size; i++)
    if (map->keys[i]) *map_insert(&bigger, map->keys[i]) = map->values[i];
  free(map->keys);
  free(map->values);
  *map = bigger;
}

uint64_t *map_insert(map_t *map, uint64_t key) {
  if ((map->used + 1) * 2 > map->size) map_grow(map);
  uint64_t mask = map->size - 1;
  for (uint64_t i = mix64(key) & mask;; i = (i + 1) & mask) {
    if (map->keys[i] == key) return &map->values[i];
    if (map->keys[i] == 0) {
      map->keys[i] = key;
      map->values[i] = 0;
      map->used++;
      return &map->values[i];
    }
  }
}

// decode

uint16_t pc_hash(uint64_t pc) {
  uint64_t low = (pc >> 2) & 0xffff;
  uint64_t mid = (pc >> 18) & 0xffff;
  uint64_t high = ((pc >> 1) & 1) << 15 | ((pc >> 34) & 0x3fff);
  return (uint16_t)(low ^ mid ^ high);
}

decoded_t decode_insn(uint32_t insn) {
  decoded_t d;
  int opcode = insn & 0x7f;
  int funct5 = (insn >> 27) & 0x1f;
  d.rd = (insn >> 7) & 0x1f;
  d.rs1 = (insn >> 15) & 0x1f;
  d.rs2 = (insn >> 20) & 0x1f;
  d.funct3 = (insn >> 12) & 0x7;
  d.cls = INSN_OTHER;
  switch (opcode) {
    case 0x03:
      d.cls = d.funct3 <= 6 ? INSN_LOAD_INT : INSN_OTHER;
      break;
    case 0x07:
      d.cls = (d.funct3 == 2 || d.funct3 == 3) ? INSN_LOAD_FP : INSN_OTHER;
      break;
    case 0x13:
    case 0x1b:
      d.cls = INSN_ALU1;
      break;
    case 0x33:
    case 0x3b:
      d.cls = INSN_ALU2;
      break;
    case 0x37:
    case 0x17:
    case 0x6f:
    case 0x67:
    case 0x73:
    case 0x2f:
      d.cls = INSN_NLD;
      break;
    case 0x53:
      // compares, conversions to integer, moves and classify write x registers
      if (funct5 == 0x14 || funct5 == 0x18 || funct5 == 0x1c) d.cls = INSN_NLD;
      break;
    default:
      break;
  }
  return d;
}

// memory image and page tables

#define REVERSE_NONE UINT64_MAX

static map_t pages;
static map_t reverse_pages;
static map_t memory;
static uint64_t garbage_seed = 1;

static uint64_t page_key(int asid, uint64_t vpn) { return ((uint64_t)(asid & 0xffff) << 40 | vpn) + 1; }

static uint64_t reverse_key(int asid, uint64_t ppn) { return ((uint64_t)(asid & 0xffff) << 44 | ppn) + 1; }

void mpf_env_clear(int seed) {
  map_clear(&pages);
  map_clear(&reverse_pages);
  map_clear(&memory);
  garbage_seed = (uint64_t)seed * 0x5851f42d4c957f2dull + 1;
}

// A page moved to another physical page no longer maps back from the old one.
void mpf_env_map(int asid, int64_t vpn, int64_t ppn, int flags) {
  vpn &= (1ll << 36) - 1;
  ppn &= (1ll << 44) - 1;
  uint64_t *old = map_find(&pages, page_key(asid, (uint64_t)vpn));
  if (old && (int64_t)(*old >> 8) != ppn) {
    uint64_t *back = map_find(&reverse_pages, reverse_key(asid, *old >> 8));
    if (back && (int64_t)(*back >> 8) == vpn) *back = REVERSE_NONE;
  }
  *map_insert(&pages, page_key(asid, vpn)) = (uint64_t)ppn << 8 | (flags & 0xff);
  *map_insert(&reverse_pages, reverse_key(asid, ppn)) = (uint64_t)vpn << 8 | (flags & 0xff);
}

int mpf_env_walk(int asid, int64_t vpn, int64_t *ppn, int *flags) {
  uint64_t *entry = map_find(&pages, page_key(asid, (uint64_t)vpn & ((1ull << 36) - 1)));
  if (!entry) {
    *ppn = 0;
    *flags = PAGE_FAULT;
    return 0;
  }
  *ppn = (int64_t)(*entry >> 8);
  *flags = (int)(*entry & 0xff);
  return 1;
}

int mpf_env_reverse(int asid, int64_t ppn, int64_t *vpn, int *flags) {
  uint64_t *entry = map_find(&reverse_pages, reverse_key(asid, (uint64_t)ppn & ((1ull << 44) - 1)));
  if (!entry || *entry == REVERSE_NONE) return 0;
  *vpn = (int64_t)(*entry >> 8);
  *flags = (int)(*entry & 0xff);
  return 1;
}

uint64_t env_read64(uint64_t pa) {
  uint64_t *word = map_find(&memory, (pa >> 3) + 1);
  return word ? *word : mix64((pa >> 3) ^ garbage_seed);
}

int64_t mpf_env_read64(int64_t pa) { return (int64_t)env_read64((uint64_t)pa); }

void mpf_env_write64(int64_t pa, int64_t data) { *map_insert(&memory, ((uint64_t)pa >> 3) + 1) = (uint64_t)data; }

int env_translate(int asid, uint64_t va, uint64_t *pa, int *flags) {
  int64_t ppn;
  uint64_t top = va >> 47;
  if (top != 0 && top != 0x1ffff) return 0;
  if (!mpf_env_walk(asid, (int64_t)((va >> 12) & ((1ull << 36) - 1)), &ppn, flags)) return 0;
  *pa = (uint64_t)ppn << 12 | (va & 0xfff);
  return 1;
}

int mpf_env_write_va(int asid, int64_t va, int64_t data) {
  uint64_t pa;
  int flags;
  if (!env_translate(asid, (uint64_t)va, &pa, &flags)) return 0;
  mpf_env_write64((int64_t)pa, data);
  return 1;
}

int env_load_value(int asid, uint64_t va, int funct3, uint64_t *value) {
  uint64_t pa;
  int flags;
  int size = 1 << (funct3 & 3);
  int offset = va & 7;
  if (offset + size > 8) return 0;
  if (!env_translate(asid, va, &pa, &flags)) return 0;
  if ((flags & (PAGE_FAULT | PAGE_R | PAGE_U | PAGE_C)) != (PAGE_R | PAGE_U | PAGE_C)) return 0;
  uint64_t word = env_read64(pa & ~7ull) >> (offset * 8);
  if (size < 8) {
    uint64_t mask = (1ull << (size * 8)) - 1;
    word &= mask;
    if (funct3 < 4 && (word >> (size * 8 - 1)) & 1) word |= ~mask;
  }
  *value = word;
  return 1;
}
