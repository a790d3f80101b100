#ifndef NFE_REGS_H
#define NFE_REGS_H

/* stall events, as bit positions of event_o, for the core's hpmevent selectors */
#define NFE_EVENT_DELIVERY_BUBBLE 0u
#define NFE_EVENT_ICACHE_MISS 1u
#define NFE_EVENT_ITLB_MISS 2u
#define NFE_EVENT_UOC_MISS 3u
#define NFE_EVENT_OVERRIDE_BUBBLE 4u
#define NFE_EVENT_PREDECODE_CORRECTION 5u
#define NFE_EVENT_REDIRECT_RECOVERY 6u
#define NFE_EVENT_FTQ_FULL 7u
#define NFE_EVENT_UOPQ_FULL 8u
#define NFE_EVENT_COUNT 9u

/* fault causes carried by fault micro-ops, as in mcause */
#define NFE_CAUSE_INSTR_ACCESS_FAULT 1u
#define NFE_CAUSE_ILLEGAL_INSTR 2u
#define NFE_CAUSE_INSTR_PAGE_FAULT 12u

#endif
