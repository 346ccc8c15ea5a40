"""Inline scenarios for the record ring at its full boundary."""

from dv.model.ring_vectors import ring_tight
from dv.model.vectors import scenario


@scenario("ring_tight_2")
def _ring_tight_2(sc):
    """Admission at the full boundary of a ring of two slots, with the edges of a job
    that waits for a slot."""
    ring_tight(sc, 2)


@scenario("ring_tight_3")
def _ring_tight_3(sc):
    """The same sweeps on a ring of three slots, which holds two records."""
    ring_tight(sc, 3)
