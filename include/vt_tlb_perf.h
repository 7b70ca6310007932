/* Veldt-TLB performance event numbers (bit positions of perf_event) */
#ifndef VT_TLB_PERF_H
#define VT_TLB_PERF_H

#define VT_TLB_EV_HIT 0
#define VT_TLB_EV_MISS 1
#define VT_TLB_EV_WALK 2
#define VT_TLB_EV_PTE_READ 3
#define VT_TLB_EV_MERGE 4
#define VT_TLB_EV_ALLOC 5
#define VT_TLB_EV_FENCE 6
#define VT_TLB_EV_SWEEP 7
#define VT_TLB_EV_RETRY_IHIT 8
#define VT_TLB_EV_RETRY_IWALK 9
#define VT_TLB_EV_RETRY_DHIT 10
#define VT_TLB_EV_RETRY_DWALK 11
#define VT_TLB_EV_COUNT 12

#endif
