ROOT := $(abspath ../../..)
NAME := gather

include ../lemma.mk
