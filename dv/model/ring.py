# ============================================================================
# ring.py
# Ring fetches and status records of the weights-only build
# ============================================================================

"""Status records of ``ivm_top_weights`` from the ring entries that it fetches
(Interface Specification, sections 8.3, 8.5 and 8.6).

Calls are made in the order in which the design sees the events: ``fetch`` for
every ring entry taken, ``fetch_failed`` for an entry answered with an error,
``groups_done`` once every group of a slot has been computed, ``write_failed``
before the slot completes when a record write of it is refused. A slot record
is issued when its bank completes and a fetch-failure record when its entry
fails, and the write response of each is taken to return at once.
"""

from dataclasses import dataclass

from .control import ERR_AXI, ERR_DESC_REJECT, ControlModel, ErrorEvent, RegisterModel
from .memory_image import STATUS_FETCH_FAILED, STATUS_OK, STATUS_WRITE_FAILED, StatusRecord

STATUS_INCOMPLETE = 3

# Group numbers of an AXI error outside a group record
GROUP_FETCH_FAILED  = 126
GROUP_STATUS_FAILED = 127


@dataclass
class SlotAccount:
    first: int = None
    last: int = None
    groups: int = 0
    rejected: int = 0
    failed_groups: int = None
    resp: int = 0
    status_refused: bool = False


class RingModel:
    def __init__(self, num_group, num_layer):
        self.regs = RegisterModel()
        self.control = ControlModel(num_group=num_group, num_layer=num_layer, regs=self.regs,
                                    weights_only=True)
        self.control.set_enable(True)
        self.indices = {}
        self.accounts = {}
        self.lost = 0
        self.records = []
        self.rejected = []
        self.accepted = []

    # ---- ring --------------------------------------------------------------

    def fetch(self, index, descriptor):
        self.indices[id(descriptor)] = index
        self.control.push(descriptor)
        self._events()

    def fetch_failed(self, index, resp):
        self.regs.errors([ErrorEvent(ERR_AXI, 0, GROUP_FETCH_FAILED)])
        self._issue(StatusRecord(slot=0, status=STATUS_FETCH_FAILED, groups=0, code=ERR_AXI,
                                 ring_index=index, resp=resp))

    # ---- slots -------------------------------------------------------------

    def groups_done(self, slot):
        """Every dispatched group of the slot has been computed, in order."""
        control = self.control
        while control.pending_tasks:
            task = control.task_dispatched()
            control.group_done(task.bank, task.slot, task.group)
            self._events()
            if task.slot == slot and not any(t.slot == slot for t in control.pending_tasks):
                break
        self._events()

    def write_failed(self, slot, group, groups_before, resp):
        """A write into the record of ``group`` is refused, ``groups_before`` groups of
        the slot having been written ahead of it."""
        account = self.accounts[slot]
        account.failed_groups = groups_before
        account.resp = resp
        self.regs.errors([ErrorEvent(ERR_AXI, slot, group)])

    def refuse_status(self, slot):
        """The write of the slot's status record will be refused."""
        self.accounts[slot].status_refused = True

    def holds(self, slot):
        return self.control.bank_holding(slot) is not None and slot in self.accounts

    # ---- events ------------------------------------------------------------

    def _events(self):
        for event in self.control.take_events():
            kind = event[0]
            if kind == "assign":
                self.accounts[event[2]] = SlotAccount()
            elif kind == "accept":
                descriptor = event[1]
                account = self.accounts[descriptor.slot % 256]
                index = self.indices[id(descriptor)]
                if account.first is None:
                    account.first = index
                account.last = index
                account.groups += len(descriptor.groups())
                self.accepted.append(descriptor)
            elif kind == "reject":
                descriptor = event[1]
                slot = descriptor.slot % 256
                self.rejected.append((descriptor, event[2]))
                if self.holds(slot):
                    self.accounts[slot].rejected += 1
                else:
                    self.lost += 1
            elif kind == "complete":
                self._complete(event[2])

    def _complete(self, slot):
        account = self.accounts.pop(slot)
        record = StatusRecord(slot=slot, status=STATUS_OK, groups=account.groups,
                              first=account.first, last=account.last,
                              rejected=account.rejected)
        if account.failed_groups is not None:
            record.status, record.code = STATUS_WRITE_FAILED, ERR_AXI
            record.groups, record.resp = account.failed_groups, account.resp
        elif account.rejected:
            record.status, record.code = STATUS_INCOMPLETE, ERR_DESC_REJECT
        if account.status_refused:
            record.written = False
            self.regs.errors([ErrorEvent(ERR_AXI, slot, GROUP_STATUS_FAILED)])
        self._issue(record)
        self.control.status_written(slot)
        self._events()

    def _issue(self, record):
        record.lost = self.lost
        self.lost = 0
        self.records.append(record)
