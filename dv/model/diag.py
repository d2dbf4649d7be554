# Runs, batches and diagnosis

from dataclasses import dataclass, field
from functools import lru_cache

import march
from memory import run_stream
from shapes import R32, S32, S72, SHAPES, T128

NOT_RUN, PASS, FAIL, ABORTED = 0, 1, 2, 5
FIFO_DEPTH = 4
DROPPED_LIMIT = 65535

# Ops of one element within IN_FLIGHT_SURE positions after the op whose fail fills
# the FIFO are issued before the stop, because the fail latency is at least four
# cycles. No op beyond IN_FLIGHT_LIMIT positions is issued. A fail in between
# depends on the stop latency, and the model refuses it.
IN_FLIGHT_SURE = 3
IN_FLIGHT_LIMIT = 24

BUILDS = {
    "default": ((S72, 8), (S72, 8), (T128, 16), (S32, 16)),
    "reduced": ((S72, 1), (T128, 1), (S32, 1), (R32, 1)),
}


class ScheduleError(Exception):
    pass


def cluster_members(build):
    """Global memory indices of each cluster."""
    members, first = [], 0
    for _, count in BUILDS[build]:
        members.append(list(range(first, first + count)))
        first += count
    return members


def sram_controllers(build):
    """Controllers whose cluster holds SRAMs, the ones the March model covers."""
    return [c for c, (shape, _) in enumerate(BUILDS[build]) if shape in SHAPES]


def sram_memories(build):
    """Global indices of the memories in SRAM clusters."""
    members = cluster_members(build)
    return [index for c in sram_controllers(build) for index in members[c]]


def shape_of(build, memory_index):
    for cluster, indices in enumerate(cluster_members(build)):
        if memory_index in indices:
            return BUILDS[build][cluster][0]
    raise ValueError("no memory %d in the %s build" % (memory_index, build))


@dataclass
class ControllerConfig:
    algo: int = 0
    order: int = 0
    background: int = 0
    stop_on_fail: int = 0
    stop_at_enable: int = 0
    pause_shift: int = 0
    pause: int = march.DEFAULT_PAUSE
    diag_start: int = 0
    stop_element: int = 0
    stop_address: int = 0
    stop_op: int = 0
    store: tuple = None

    def line(self, controller):
        return "ctrl %d %d %d %d %d %d %d %d %d %d %x %d" % (
            controller, self.algo, self.order, self.background, self.stop_on_fail,
            self.stop_at_enable, self.pause_shift, self.pause, self.diag_start,
            self.stop_element, self.stop_address, self.stop_op)


@lru_cache(maxsize=64)
def stream_for(shape, algo, order, background, pause, pause_shift, store):
    return march.op_stream(shape, algo, order, background, pause, pause_shift,
                           list(store) if store else None)


@dataclass
class ControllerResult:
    fifo: list = field(default_factory=list)
    dropped: int = 0
    overflow: int = 0
    stopped: int = 0
    filled: int = 0
    readout: dict = field(default_factory=dict)
    bounds: list = field(default_factory=list)


def form_batches(build, selected, weights, budget):
    """Batches per controller and memories never admitted.

    Only schedules that do not depend on admission timing are accepted: either
    everything admissible fits under the budget at once, or one controller runs.
    """
    batches, never = [], []
    lists = []
    for members in cluster_members(build):
        chosen = [index for index in members if index in selected]
        heavy = [index for index in chosen if weights.get(index, 1) > budget]
        light = [index for index in chosen if index not in heavy]
        if heavy and max(light, default=-1) > min(heavy):
            raise ScheduleError("a memory above the budget must come last in its cluster")
        never += heavy
        lists.append(light)
    total = sum(weights.get(index, 1) for chosen in lists for index in chosen)
    busy = [chosen for chosen in lists if chosen]
    if total <= budget:
        return [[chosen] if chosen else [] for chosen in lists], never
    if len(busy) > 1:
        raise ScheduleError("batches depend on admission timing")
    for chosen in lists:
        controller_batches, current, load = [], [], 0
        for index in chosen:
            weight = weights.get(index, 1)
            if load + weight > budget:
                controller_batches.append(current)
                current, load = [], 0
            current.append(index)
            load += weight
        if current:
            controller_batches.append(current)
        batches.append(controller_batches)
    return batches, never


def run_controller(build, controller, config, batches, memories, store=None):
    """Results of one controller's memories and its diagnosis state."""
    members = cluster_members(build)[controller]
    shape = BUILDS[build][controller][0]
    if not any(batches):
        return {}, ControllerResult()
    if shape not in SHAPES:
        raise ScheduleError("the March model has no %s controller" % shape.name)
    stream = stream_for(shape, config.algo, config.order, config.background, config.pause,
                     config.pause_shift, tuple(store) if store else None)
    elements = march.program_elements(config.algo, store)
    bound = march.time_bound(shape, elements)

    stop_position = None
    if config.stop_at_enable:
        for position, op in enumerate(stream):
            if (op.kind != "P" and op.element == config.stop_element
                    and op.address == config.stop_address and op.index == config.stop_op):
                stop_position = position
                break

    state = ControllerResult()
    results = {}
    first = max(config.diag_start, 1)
    ended = False
    for batch in batches:
        if ended:
            for index in batch:
                results[index] = NOT_RUN
            continue
        state.bounds.append(bound)
        issued = stream if stop_position is None else stream[:stop_position + 1]
        fails = {index: run_stream(memories[index], issued) for index in batch}
        failing = {}
        for index in batch:
            for position, returned, expected in fails[index]:
                failing.setdefault(position, {})[index] = returned ^ expected

        # Failing cycles in issue order
        last_position = None
        for number, position in enumerate(sorted(failing), start=1):
            if number < first:
                continue
            op = stream[position]
            bitmap = 0
            for index in failing[position]:
                bitmap |= 1 << members.index(index)
            if len(state.fifo) < FIFO_DEPTH:
                state.fifo.append((op.element, op.index, op.address, bitmap))
                if config.stop_on_fail and len(state.fifo) == FIFO_DEPTH:
                    state.filled = 1
                    last_position = position
                    break
            else:
                state.dropped = min(state.dropped + 1, DROPPED_LIMIT)
                state.overflow = 1

        # Batch end
        if state.filled:
            for index in batch:
                results[index] = stopped_result(stream, last_position,
                                                [p for p, _, _ in fails[index]], index)
            ended = True
        elif stop_position is not None:
            state.stopped = 1
            for index in batch:
                results[index] = FAIL if fails[index] else ABORTED
                difference = 0
                for position, returned, expected in fails[index]:
                    if position == stop_position:
                        difference = returned ^ expected
                state.readout[members.index(index)] = difference
            ended = True
        else:
            for index in batch:
                results[index] = FAIL if fails[index] else PASS
    return results, state


def stopped_result(stream, last_position, positions, index):
    """FAIL when an op issued before the stop failed, in flight ones included."""
    element = stream[last_position].element
    issued = [p for p in positions if p <= last_position or (
        p - last_position <= IN_FLIGHT_SURE and stream[p].element == element)]
    unsure = [p for p in positions if p not in issued and p - last_position <= IN_FLIGHT_LIMIT]
    if issued:
        return FAIL
    if unsure:
        raise ScheduleError("result of memory %d depends on the stop latency" % index)
    return ABORTED


def readout_window(difference, window):
    return (difference >> (32 * window)) & 0xFFFFFFFF
