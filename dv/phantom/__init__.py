"""Short list-mode scans of sources that move with an irregular breathing trace."""

from phantom.breathing import BreathingTrace
from phantom.scan import (Phantom, Source, TransaxialTable, default_sources, equal_count_gates,
                          event_word, pack_beats, polarity_sources, ring_table, rings_for,
                          scripted_words, time_tag_word, zone_bounds)

__all__ = ["BreathingTrace", "Phantom", "Source", "TransaxialTable", "default_sources",
           "equal_count_gates", "event_word", "pack_beats", "polarity_sources", "ring_table",
           "rings_for", "scripted_words", "time_tag_word", "zone_bounds"]
