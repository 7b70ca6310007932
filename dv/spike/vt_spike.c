// Loads, stores and fetches through the generated page tables on Spike

#include <stdint.h>

// modes of vt_spike_gen.py
#define HOW_VS 1
#define HOW_U 3
#define HOW_VU 4
#define HOW_HU 5

#define CAUSE_FETCH_ACCESS 1
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_STORE_ACCESS 7
#define CAUSE_FETCH_PAGE_FAULT 12
#define CAUSE_LOAD_PAGE_FAULT 13
#define CAUSE_STORE_PAGE_FAULT 15
#define CAUSE_FETCH_GUEST_PAGE_FAULT 20
#define CAUSE_LOAD_GUEST_PAGE_FAULT 21
#define CAUSE_STORE_GUEST_PAGE_FAULT 23

#define MSTATUS_MPP (3UL << 11)
#define MSTATUS_MPP_S (1UL << 11)
#define MSTATUS_MPRV (1UL << 17)
#define MSTATUS_SUM (1UL << 18)
#define MSTATUS_MXR (1UL << 19)
#define MSTATUS_MPV (1UL << 39)
#define HSTATUS_SPVP (1UL << 8)

#define PMP_NAPOT_RWX 0x1f
#define SYS_WRITE 64

#define csr_read(name)                                      \
  ({                                                        \
    uint64_t csr_value;                                     \
    __asm__ volatile("csrr %0, " #name : "=r"(csr_value)); \
    csr_value;                                              \
  })
#define csr_write(name, value) __asm__ volatile("csrw " #name ", %0" ::"r"((uint64_t)(value)))

struct vt_case {
  uint64_t satp;
  uint64_t vsatp;
  uint64_t hgatp;
  uint64_t va;
  uint64_t how;
  uint64_t probe;
  uint64_t sstatus;
  uint64_t vsstatus;
  uint64_t check_pa;
  uint64_t value;
  uint64_t scause;
  uint64_t htval;
  uint64_t stval;
  uint64_t mcause;
  uint64_t changed;
};

struct vt_result {
  uint64_t value;
  uint64_t scause;
  uint64_t htval;
  uint64_t stval;
  uint64_t mcause;
  uint64_t mtval;
  uint64_t changed;
};

extern const struct vt_case vt_cases[];
extern const uint64_t vt_case_count;
extern const uint64_t vt_frames[];
extern const uint64_t vt_frame_count;
extern struct vt_result vt_results[];

extern void vt_enter(uint64_t va, uint64_t pc);
extern char vt_probe_load[];
extern char vt_probe_store[];
extern char vt_probe_fetch[];
extern char vt_probe_hlv[];
extern char vt_probe_hsv[];
extern char vt_probe_hlvx[];
extern char vt_probe_amo[];
extern char vt_probe_trap[];
extern char vt_user_load[];
extern char vt_user_store[];
extern char vt_user_fetch[];
extern char vt_user_amo[];

// indexed by the probe number of vt_spike_gen.py
static char *const vt_probes[] = {vt_probe_load, vt_probe_store, vt_probe_fetch, vt_probe_hlv,
                                  vt_probe_hsv,  vt_probe_hlvx,  vt_probe_amo,   vt_user_load,
                                  vt_user_store, vt_user_fetch,  vt_user_amo};

volatile struct vt_result vt_trap;
volatile uint64_t tohost __attribute__((section(".tohost"), aligned(64)));
volatile uint64_t fromhost __attribute__((section(".tohost"), aligned(64)));

static volatile uint64_t syscall_block[8] __attribute__((aligned(64)));
static char line[192];

static void htif_write(const char *text, uint64_t length) {
  syscall_block[0] = SYS_WRITE;
  syscall_block[1] = 1;
  syscall_block[2] = (uint64_t)(uintptr_t)text;
  syscall_block[3] = length;
  __sync_synchronize();
  tohost = (uint64_t)(uintptr_t)syscall_block;
  while (fromhost == 0) {
  }
  fromhost = 0;
}

static char *put_text(char *out, const char *text) {
  while (*text) *out++ = *text++;
  return out;
}

static char *put_hex(char *out, uint64_t value) {
  *out++ = ' ';
  for (int shift = 60; shift >= 0; shift -= 4) *out++ = "0123456789abcdef"[(value >> shift) & 15];
  return out;
}

// "lui a0, frame" and "ecall", as frame_word() in vt_spike_gen.py
static uint64_t frame_word(uint64_t frame) { return (0x73UL << 32) | (frame << 12) | 0x537; }

static void fill_frames(void) {
  for (uint64_t k = 0; k < vt_frame_count; k++) {
    volatile uint64_t *page = (volatile uint64_t *)(uintptr_t)(vt_frames[k] << 12);
    for (int word = 0; word < 512; word++) page[word] = frame_word(vt_frames[k]);
  }
  __asm__ volatile("fence.i" ::: "memory");
}

// Count the data words a run changed and put them back, so that a store
// that went to the wrong frame is seen and spoils no later case.
static uint64_t restore_frames(void) {
  uint64_t changed = 0;

  for (uint64_t k = 0; k < vt_frame_count; k++) {
    volatile uint64_t *page = (volatile uint64_t *)(uintptr_t)(vt_frames[k] << 12);
    uint64_t word_value = frame_word(vt_frames[k]);
    for (int word = 0; word < 512; word++) {
      if (page[word] != word_value) {
        page[word] = word_value;
        changed++;
      }
    }
  }
  if (changed) __asm__ volatile("fence.i" ::: "memory");
  return changed;
}

static int case_passed(const struct vt_case *c, const struct vt_result *r) {
  return r->value == c->value && r->scause == c->scause && r->htval == c->htval &&
         r->stval == c->stval && r->mcause == c->mcause && r->changed == c->changed;
}

static void run_case(const struct vt_case *c, struct vt_result *r) {
  uint64_t status;

  csr_write(satp, c->satp);
  csr_write(vsatp, c->vsatp);
  csr_write(hgatp, c->hgatp);
  __asm__ volatile("sfence.vma" ::: "memory");
  __asm__ volatile("hfence.gvma" ::: "memory");
  __asm__ volatile("hfence.vvma" ::: "memory");

  status = csr_read(vsstatus);
  status &= ~(MSTATUS_SUM | MSTATUS_MXR);
  csr_write(vsstatus, status | c->vsstatus);

  // HLV, HLVX and HSV take VU privilege when SPVP is clear
  status = csr_read(hstatus) & ~HSTATUS_SPVP;
  if (c->how != HOW_HU) status |= HSTATUS_SPVP;
  csr_write(hstatus, status);

  // MPP stays 0 (U) for U and VU runs
  status = csr_read(mstatus);
  status &= ~(MSTATUS_MPP | MSTATUS_MPV | MSTATUS_MPRV | MSTATUS_SUM | MSTATUS_MXR);
  status |= c->sstatus;
  if (c->how != HOW_U && c->how != HOW_VU) status |= MSTATUS_MPP_S;
  if (c->how == HOW_VS || c->how == HOW_VU) status |= MSTATUS_MPV;
  csr_write(mstatus, status);

  vt_enter(c->va, (uint64_t)(uintptr_t)vt_probes[c->probe]);

  r->value = vt_trap.value;
  if (c->check_pa) r->value = *(volatile uint64_t *)(uintptr_t)c->check_pa;
  r->scause = vt_trap.scause;
  r->htval = vt_trap.htval;
  r->stval = vt_trap.stval;
  r->mcause = vt_trap.mcause;
  r->mtval = vt_trap.mtval;
  r->changed = restore_frames();
}

int vt_main(void) {
  int failed = 0;

  fill_frames();

  // open PMP for S and U, delegate access, page and guest-page faults to HS
  csr_write(pmpaddr0, ~0UL);
  csr_write(pmpcfg0, PMP_NAPOT_RWX);
  csr_write(medeleg, (1UL << CAUSE_FETCH_ACCESS) | (1UL << CAUSE_LOAD_ACCESS) |
                         (1UL << CAUSE_STORE_ACCESS) | (1UL << CAUSE_FETCH_PAGE_FAULT) |
                         (1UL << CAUSE_LOAD_PAGE_FAULT) | (1UL << CAUSE_STORE_PAGE_FAULT) |
                         (1UL << CAUSE_FETCH_GUEST_PAGE_FAULT) |
                         (1UL << CAUSE_LOAD_GUEST_PAGE_FAULT) |
                         (1UL << CAUSE_STORE_GUEST_PAGE_FAULT));
  csr_write(mideleg, 0);
  csr_write(mie, 0);
  csr_write(stvec, (uint64_t)(uintptr_t)vt_probe_trap);
  csr_write(hedeleg, 0);
  csr_write(hideleg, 0);

  for (uint64_t k = 0; k < vt_case_count; k++) {
    const struct vt_case *c = &vt_cases[k];
    struct vt_result *r = &vt_results[k];
    char *out = line;

    run_case(c, r);
    if (!case_passed(c, r)) failed++;

    out = put_text(out, "result");
    out = put_hex(out, k);
    out = put_hex(out, r->value);
    out = put_hex(out, r->scause);
    out = put_hex(out, r->htval);
    out = put_hex(out, r->stval);
    out = put_hex(out, r->mcause);
    out = put_hex(out, r->mtval);
    out = put_hex(out, r->changed);
    *out++ = '\n';
    htif_write(line, (uint64_t)(out - line));
  }

  csr_write(satp, 0);
  csr_write(vsatp, 0);
  csr_write(hgatp, 0);
  return failed;
}
